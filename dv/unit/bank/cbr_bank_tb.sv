// =============================================================================
// cbr_bank_tb.sv : unit bench of one bank datapath
// =============================================================================

module cbr_bank_tb;
  import cbr_pkg::*;
  import cbr_ecc_pkg::*;
  import cbr_bank_tb_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned READ_LIMIT = 4000;

  // ---------------------------------------------------------------------------
  // Clock, reset and configuration
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            ready = 1'b1;
  logic            code_pending = 1'b0;
  logic            swap_invalidate = 1'b0;
  ecc_mode_e       mode = MODE_SECDED;
  cfg_t            cfg;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: bench ran past %0d cycles", WATCHDOG_CYCLES);
      $display("FAIL cbr_bank_tb watchdog");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Design and models
  // ---------------------------------------------------------------------------
  cbr_macro_if macro ();
  cbr_host_if host ();
  cbr_bank_if rec_rd ();
  cbr_bank_if repair_rd ();
  cbr_bank_if bist_rd ();
  cbr_bank_if test_rd ();
  cbr_pe_if rec_pe ();
  cbr_pe_if repair_pe ();
  cbr_pe_if user_pe ();

  cbr_bank #(
      .BANK_ID(0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .ready          (ready),
      .code_pending   (code_pending),
      .swap_invalidate(swap_invalidate),
      .rec_hold       (1'b0),
      .repair_hold    (1'b0),
      .mode           (mode),
      .macro          (macro),
      .host           (host),
      .rec_rd         (rec_rd),
      .repair_rd      (repair_rd),
      .bist_rd        (bist_rd),
      .test_rd        (test_rd),
      .rec_pe         (rec_pe),
      .repair_pe      (repair_pe),
      .user_pe        (user_pe),
      .erase_ok       (),
      .erase_psect    ()
  );

  cbr_bank_macro_stub u_stub (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .pins (macro)
  );

  cbr_bank_client_bfm #(
      .NAME("bist")
  ) u_bist (
      .clk  (clk),
      .rst_n(rst_n),
      .port (bist_rd)
  );

  cbr_bank_client_bfm #(
      .NAME("test")
  ) u_test (
      .clk  (clk),
      .rst_n(rst_n),
      .port (test_rd)
  );

  cbr_bank_client_bfm #(
      .NAME("rec")
  ) u_rec (
      .clk  (clk),
      .rst_n(rst_n),
      .port (rec_rd)
  );

  cbr_bank_client_bfm #(
      .NAME("repair")
  ) u_repair (
      .clk  (clk),
      .rst_n(rst_n),
      .port (repair_rd)
  );

  // ---------------------------------------------------------------------------
  // Program and erase issuers, in priority order
  // ---------------------------------------------------------------------------
  localparam int ISSUERS = 3;
  localparam int ISSUER_REC = 0;
  localparam int ISSUER_REPAIR = 1;
  localparam int ISSUER_USER = 2;

  logic       [ISSUERS-1:0] cmd_valid = '0;
  pe_op_e                   cmd_op         [ISSUERS];
  maddr_t                   cmd_addr       [ISSUERS];
  line_t                    cmd_data       [ISSUERS];
  logic       [ISSUERS-1:0] cmd_ready;
  logic       [ISSUERS-1:0] pe_busy;
  logic       [ISSUERS-1:0] pe_done;
  pe_status_e               pe_status      [ISSUERS];
  string                    issuer_name    [ISSUERS] = '{"rec", "repair", "user"};

  initial begin
    for (int i = 0; i < ISSUERS; i++) begin
      cmd_op[i]   = PE_PROG;
      cmd_addr[i] = '0;
      cmd_data[i] = '0;
    end
  end

  assign rec_pe.cmd_valid          = cmd_valid[ISSUER_REC];
  assign rec_pe.cmd_op             = cmd_op[ISSUER_REC];
  assign rec_pe.cmd_addr           = cmd_addr[ISSUER_REC];
  assign rec_pe.cmd_data           = cmd_data[ISSUER_REC];
  assign rec_pe.cmd_lsect_valid    = 1'b0;
  assign rec_pe.cmd_lsect          = '0;
  assign repair_pe.cmd_valid       = cmd_valid[ISSUER_REPAIR];
  assign repair_pe.cmd_op          = cmd_op[ISSUER_REPAIR];
  assign repair_pe.cmd_addr        = cmd_addr[ISSUER_REPAIR];
  assign repair_pe.cmd_data        = cmd_data[ISSUER_REPAIR];
  assign repair_pe.cmd_lsect_valid = 1'b0;
  assign repair_pe.cmd_lsect       = '0;
  assign user_pe.cmd_valid         = cmd_valid[ISSUER_USER];
  assign user_pe.cmd_op            = cmd_op[ISSUER_USER];
  assign user_pe.cmd_addr          = cmd_addr[ISSUER_USER];
  assign user_pe.cmd_data          = cmd_data[ISSUER_USER];
  assign user_pe.cmd_lsect_valid   = 1'b0;
  assign user_pe.cmd_lsect         = '0;

  assign cmd_ready                 = {user_pe.cmd_ready, repair_pe.cmd_ready, rec_pe.cmd_ready};
  assign pe_busy                   = {user_pe.busy, repair_pe.busy, rec_pe.busy};
  assign pe_done                   = {user_pe.done, repair_pe.done, rec_pe.done};
  assign pe_status[ISSUER_REC]     = rec_pe.status;
  assign pe_status[ISSUER_REPAIR]  = repair_pe.status;
  assign pe_status[ISSUER_USER]    = user_pe.status;

  // ---------------------------------------------------------------------------
  // Command ownership monitor
  // ---------------------------------------------------------------------------
  // The issuer whose command was taken last owns busy and done until its done.
  // The others must see neither, and only the highest valid issuer is taken.
  int              owner = -1;
  bit              running = 0;
  int unsigned     owner_errors = 0;
  longint unsigned done_cycle       [ISSUERS];
  int unsigned     done_count       [ISSUERS];

  initial begin
    for (int i = 0; i < ISSUERS; i++) begin
      done_cycle[i] = 0;
      done_count[i] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owner   = -1;
      running = 0;
    end else begin
      for (int i = 0; i < ISSUERS; i++) begin
        bit own;
        own = running && (i == owner);
        if (pe_done[i] && !own) begin
          $error("%s issuer saw done of a command it does not own", issuer_name[i]);
          owner_errors++;
        end
        if (pe_busy[i] !== (own && !pe_done[i])) begin
          $error("%s issuer busy %b, expected %b", issuer_name[i], pe_busy[i], own && !pe_done[i]);
          owner_errors++;
        end
        if (pe_done[i] && own) begin
          done_cycle[i] = u_stub.cycle;
          done_count[i]++;
          running = 0;
        end
      end

      for (int i = 0; i < ISSUERS; i++) begin
        if (cmd_valid[i] && cmd_ready[i]) begin
          if (running) begin
            $error("%s command taken while another runs", issuer_name[i]);
            owner_errors++;
          end
          for (int j = 0; j < i; j++) begin
            if (cmd_valid[j]) begin
              $error("%s command taken ahead of %s", issuer_name[i], issuer_name[j]);
              owner_errors++;
            end
          end
          owner   = i;
          running = 1;
        end
      end
    end
  end

  // responses of the engine's own bank port, for pulse outcomes
  bank_rsp_e       pe_rsp_status[$];
  longint unsigned pe_rsp_cycle [$];

  always @(posedge clk) begin
    if (rst_n && dut.pe_rd.rsp_valid) begin
      pe_rsp_status.push_back(dut.pe_rd.rsp_status);
      pe_rsp_cycle.push_back(u_stub.cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Pin monitors
  // ---------------------------------------------------------------------------
  longint unsigned strobe_cycles          [$];
  maddr_t          strobe_addrs           [$];
  int unsigned     erase_segments         [$];
  int unsigned     erase_gaps             [$];
  int unsigned     erase_length = 0;
  int unsigned     erase_gap = 0;
  int unsigned     erase_total = 0;
  int unsigned     prog_segments          [$];
  int unsigned     prog_length = 0;
  int unsigned     missed_invalidates = 0;
  logic            enable_q = 1'b0;
  int              erase_psect = -1;
  int unsigned     erase_wrong_addr = 0;
  longint unsigned host_issue_cycle = 0;
  longint unsigned ready_rise_cycle = 0;
  longint unsigned prog_fall_cycle = 0;
  logic            ready_q = 1'b0;
  logic            prog_q = 1'b0;

  always @(posedge clk) begin
    if (macro.rd_strobe) begin
      strobe_cycles.push_back(cycle);
      strobe_addrs.push_back(macro.addr);
    end

    if (macro.erase_en && int'(macro.addr.psect) != erase_psect) begin
      erase_wrong_addr++;
    end

    if (macro.erase_en) begin
      if (erase_length == 0 && erase_gap != 0) begin
        erase_gaps.push_back(erase_gap);
      end
      erase_length++;
      erase_total++;
      erase_gap = 0;
    end else begin
      if (erase_length != 0) begin
        erase_segments.push_back(erase_length);
      end
      erase_length = 0;
      if (erase_segments.size() != 0) begin
        erase_gap++;
      end
    end

    if (macro.prog_en) begin
      prog_length++;
    end else if (prog_length != 0) begin
      prog_segments.push_back(prog_length);
      prog_length = 0;
    end

    // cycle marks in the macro stub's numbering
    if (rst_n && (host.fast_strobe || host.req_ready)) begin
      host_issue_cycle = u_stub.cycle;
    end
    if (ready && !ready_q) begin
      ready_rise_cycle = u_stub.cycle;
    end
    if (prog_q && !macro.prog_en) begin
      prog_fall_cycle = u_stub.cycle;
    end
    ready_q = ready;
    prog_q  = macro.prog_en;

    if (rst_n && (macro.prog_en || macro.erase_en) && !enable_q && !host.invalidate) begin
      missed_invalidates++;
    end
    enable_q <= rst_n && (macro.prog_en || macro.erase_en);
  end

  // ---------------------------------------------------------------------------
  // Host and BIST turns
  // ---------------------------------------------------------------------------
  // Host reads served since the last BIST request ended, and BIST requests
  // ended while one held host read waits, each with its largest value.
  int unsigned host_turns = 0;
  int unsigned host_turns_most = 0;
  int unsigned bist_in_wait = 0;
  int unsigned bist_in_wait_most = 0;

  always @(posedge clk) begin
    if (rst_n && (host.fast_strobe || host.req_ready)) begin
      host_turns++;
      if (host_turns > host_turns_most) host_turns_most = host_turns;
    end
    if (rst_n && bist_rd.req_valid && bist_rd.req_ready) begin
      host_turns = 0;
    end

    if (rst_n && host.req_valid && !host.req_ready) begin
      if (bist_rd.req_valid && bist_rd.req_ready) begin
        bist_in_wait++;
        if (bist_in_wait > bist_in_wait_most) bist_in_wait_most = bist_in_wait;
      end
    end else begin
      bist_in_wait = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic maddr_t line_addr(input int unsigned psect, input int unsigned line);
    return '{psect: PSECT_W'(psect), line: LINE_W'(line)};
  endfunction

  function automatic int unsigned ones(input codeword_t value);
    int unsigned count = 0;
    for (int i = 0; i < CODE_W; i++) begin
      count += int'(value[i]);
    end
    return count;
  endfunction

  // Expected response of a client read, from the macro stub cells and the
  // noise masks given to its reads, voted per bit by the bench.
  function automatic expect_t expect_read(input maddr_t addr, input ref_t code,
                                          input codeword_t noise[$]);
    expect_t     exp;
    codeword_t   raws        [$];
    codeword_t   voted;
    int unsigned errors_left;
    foreach (noise[i]) begin
      raws.push_back(u_stub.read_value(addr, code) ^ noise[i]);
    end
    for (int b = 0; b < CODE_W; b++) begin
      int unsigned count = 0;
      foreach (raws[i]) count += int'(raws[i][b]);
      voted[b] = (2 * count > raws.size());
    end
    errors_left      = ones(voted ^ u_stub.cells(addr));
    exp.status       = RSP_OK;
    exp.check_cells  = 1'b1;
    exp.raw          = raws[raws.size()-1];
    exp.voted        = voted;
    exp.check_data   = (errors_left <= 2);
    exp.data         = u_stub.cells(addr) [DATA_W-1:0];
    exp.single       = (errors_left == 1);
    exp.double_error = (errors_left == 2);
    exp.check_pair   = 1'b0;
    exp.raw_line     = 1'b0;
    return exp;
  endfunction

  function automatic expect_t expect_status(input bank_rsp_e status);
    expect_t exp;
    exp.status       = status;
    exp.check_cells  = 1'b0;
    exp.raw          = '0;
    exp.voted        = '0;
    exp.check_data   = 1'b0;
    exp.data         = '0;
    exp.single       = 1'b0;
    exp.double_error = 1'b0;
    exp.check_pair   = 1'b0;
    exp.raw_line     = 1'b0;
    return exp;
  endfunction

  task automatic client_read(input string who, input maddr_t addr, input ref_t code,
                             input vote_e votes);
    codeword_t   noise [$];
    int unsigned reads;
    reads = (votes == VOTE_5) ? 5 : (votes == VOTE_3) ? 3 : 1;
    for (int i = 0; i < reads; i++) noise.push_back('0);
    case (who)
      "bist":  u_bist.send(addr, code, votes, expect_read(addr, code, noise));
      "test":  u_test.send(addr, code, votes, expect_read(addr, code, noise));
      "rec":   u_rec.send(addr, code, votes, expect_read(addr, code, noise));
      default: u_repair.send(addr, code, votes, expect_read(addr, code, noise));
    endcase
  endtask

  task automatic wait_clients_idle(input int unsigned limit);
    int unsigned count = 0;
    while (!(u_bist.idle() && u_test.idle() && u_rec.idle() && u_repair.idle()) &&
           count < limit) begin
      @(posedge clk);
      count++;
    end
    check(count < limit, "clients did not finish in time");
    wait_cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Host port driver, as the AHB port uses it
  // ---------------------------------------------------------------------------
  logic   addr_phase = 1'b0;
  maddr_t phase_addr = '0;

  assign host.fast_strobe = addr_phase & host.fast_ok;
  assign host.fast_addr   = phase_addr;

  initial begin
    host.req_valid = 1'b0;
    host.req_addr  = '0;
  end

  typedef struct {
    bit              fast;
    int              wait_strobe;
    longint unsigned issue_cycle;
    int              length;
    bit              single;
    bit              double_error;
    line_t           data;
  } host_result_t;

  // One transfer: address phase in cycle 0, the strobe in the cycle after
  // the issue, flags rd_wait + 1 and data rd_wait + 2 cycles after the issue.
  task automatic host_read(input maddr_t addr, output host_result_t result);
    int issue;
    int flag_at;
    int data_at;
    addr_phase <= 1'b1;
    phase_addr <= addr;
    @(posedge clk);
    result.fast = host.fast_ok;
    addr_phase <= 1'b0;
    issue   = result.fast ? 0 : -1;
    flag_at = -1;
    data_at = -1;
    if (!result.fast) begin
      host.req_valid <= 1'b1;
      host.req_addr  <= addr;
    end
    for (int k = 1; k < READ_LIMIT; k++) begin
      @(posedge clk);
      if (issue < 0 && host.req_valid && host.req_ready) begin
        issue = k;
        host.req_valid <= 1'b0;
      end
      if (issue >= 0 && k == issue + 1) begin
        check(macro.rd_strobe && macro.addr == addr,
              "host strobe missing in the cycle after issue");
      end
      if (host.flag_valid) begin
        flag_at             = k;
        result.single       = host.flag_single;
        result.double_error = host.flag_double;
      end
      if (host.data_valid) begin
        data_at     = k;
        result.data = host.data;
        break;
      end
    end
    check(issue >= 0 && data_at > 0, "host read not served");
    check(flag_at == issue + int'(cfg.rd_wait) + 1, $sformatf(
          "host flags in cycle %0d after issue %0d, expected rd_wait + 1", flag_at, issue));
    check(data_at == issue + int'(cfg.rd_wait) + 2, $sformatf(
          "host data in cycle %0d after issue %0d, expected rd_wait + 2", data_at, issue));
    result.wait_strobe = issue;
    result.issue_cycle = host_issue_cycle;
    result.length      = data_at + 1;
  endtask

  // host read of a line whose cells are known, checked for data and flags
  task automatic host_read_check(input maddr_t addr, input bit want_fast,
                                 output host_result_t result);
    codeword_t cells;
    cells = u_stub.cells(addr);
    host_read(addr, result);
    check(result.fast == want_fast, $sformatf(
          "host read took the %s path", result.fast ? "fast" : "held"));
    check(!result.single && !result.double_error, "host read flagged an error on a clean line");
    check(result.data == cells[DATA_W-1:0], "host read data differs from the cells");
  endtask

  task automatic host_wait_fast_ok(input int unsigned limit);
    int unsigned count = 0;
    while (!host.fast_ok && count < limit) begin
      @(posedge clk);
      count++;
    end
    check(host.fast_ok, "fast_ok did not rise on an idle bank");
  endtask

  // Cycles from the first cycle of a new code to the first cycle in which a
  // read may issue at it. The flag sets in the first cycle that settle-done
  // is high past the blanking and SETTLE_MIN, counted from 1, and holds from
  // the next cycle.
  function automatic int settle_span();
    int span;
    span = int'(u_stub.settle_cycles) + 2;
    if (span < int'(cfg.settle_min) + 1) span = int'(cfg.settle_min) + 1;
    if (span < int'(SETTLE_BLANK) + 3) span = int'(SETTLE_BLANK) + 3;
    return span;
  endfunction

  task automatic pe_issue(input int issuer, input pe_op_e op, input maddr_t addr, input line_t data,
                          input int unsigned limit, output pe_status_e status);
    int unsigned count = 0;
    cmd_valid[issuer] <= 1'b1;
    cmd_op[issuer]    <= op;
    cmd_addr[issuer]  <= addr;
    cmd_data[issuer]  <= data;
    do begin
      @(posedge clk);
      count++;
    end while (!(cmd_valid[issuer] && cmd_ready[issuer]) && count < limit);
    cmd_valid[issuer] <= 1'b0;
    do begin
      @(posedge clk);
      count++;
    end while (!pe_done[issuer] && count < limit);
    check(count < limit, $sformatf(
          "%s command did not end within %0d cycles", issuer_name[issuer], limit));
    status = pe_status[issuer];
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n <= 1'b0;
    addr_phase <= 1'b0;
    host.req_valid <= 1'b0;
    cmd_valid <= '0;
    u_bist.flush();
    u_test.flush();
    u_rec.flush();
    u_repair.flush();
    wait_cycles(length);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  host_result_t r;
  bit debug_on = 0;
  always @(posedge clk)
    if (debug_on && cycle % 1 == 0)
      $display(
          "DBG %0d rdi %b lo_i %b hi %b hni %b pq %b ph %b pi %b busy %b cap %b lov %b pick %0d atc %b set %b chg %b fok %b hw %b ref %0d bv %b br %b rsp %b gc %0d",
          cycle,
          dut.u_bank_arb.rd_issue,
          dut.u_bank_arb.lo_issue,
          dut.u_bank_arb.host_issue,
          dut.u_bank_arb.host_next_issue,
          dut.u_bank_arb.pair_q,
          dut.u_bank_arb.pair_host_q,
          dut.u_bank_arb.pair_issued_q,
          dut.u_bank_arb.rd_busy,
          dut.u_bank_arb.capture_now,
          dut.u_bank_arb.lo_valid,
          dut.u_bank_arb.pick,
          dut.u_bank_arb.cand_at_code,
          dut.u_bank_arb.settled,
          dut.u_bank_arb.change_now,
          dut.u_bank_arb.fast_ok_q,
          dut.u_bank_arb.host_wins,
          dut.u_bank_arb.ref_code,
          bist_rd.req_valid,
          bist_rd.req_ready,
          bist_rd.rsp_valid,
          dut.u_bank_arb.group_count_q
      );

  task automatic test_fast_path();
    codeword_t cells;
    $display("test: fast path latency");
    host_wait_fast_ok(400);
    for (int i = 0; i < 6; i++) begin
      host_read_check(line_addr(5 + i, 17 * i), 1'b1, r);
      check(r.wait_strobe == 0, "fast read did not strobe in cycle 1");
      wait_cycles(1);
    end

    // back to back, next address phase in the last data cycle
    for (int i = 0; i < 4; i++) begin
      host_read_check(line_addr(40, i), 1'b1, r);
    end

    // single and double errors seen by the flags, data corrected
    u_stub.noise_addr = line_addr(41, 9);
    u_stub.noise_masks.push_back(codeword_t'(1) << 77);
    cells = u_stub.cells(line_addr(41, 9));
    host_read(line_addr(41, 9), r);
    check(r.fast && r.single && !r.double_error, "single error not flagged on the host path");
    check(r.data == cells[DATA_W-1:0], "single error not corrected on the host path");
    u_stub.noise_masks.push_back((codeword_t'(1) << 3) | (codeword_t'(1) << 130));
    host_read(line_addr(41, 9), r);
    check(r.fast && r.double_error && !r.single, "double error not flagged on the host path");
  endtask

  task automatic test_back_to_back();
    int unsigned first;
    int          worst;
    $display("test: pipelined client reads");
    wait_cycles(2);
    first = strobe_cycles.size();
    for (int i = 0; i < 16; i++) begin
      client_read("bist", line_addr(60, i), cfg.nominal_ref, VOTE_1);
    end
    wait_clients_idle(2000);
    check(strobe_cycles.size() - first == 16, "wrong number of strobes for 16 reads");
    for (int i = first + 1; i < strobe_cycles.size(); i++) begin
      check(strobe_cycles[i] - strobe_cycles[i-1] == longint'(cfg.rd_wait) + 1, $sformatf(
            "reads %0d cycles apart, expected rd_wait + 1", strobe_cycles[i] - strobe_cycles[i-1]));
    end
    check(u_bist.responses == u_bist.accepted, "responses lost");

    // Host reads among client reads at nominal wait at most for one read. The
    // gap after each read sweeps the address phase over a whole read interval,
    // so the worst case is met as well as bounded.
    first = u_bist.accepted;
    for (int i = 0; i < 60; i++) begin
      client_read("bist", line_addr(61, i), cfg.nominal_ref, VOTE_1);
    end
    wait (u_bist.accepted > first + 2);
    worst = 0;
    for (int i = 0; i <= int'(cfg.rd_wait) + 1; i++) begin
      host_read_check(line_addr(62, i), 1'b0, r);
      check(r.wait_strobe <= int'(cfg.rd_wait) + 1, $sformatf(
            "held host read waited %0d cycles behind one read", r.wait_strobe));
      if (r.wait_strobe > worst) worst = r.wait_strobe;
      wait_cycles(i);
    end
    check(worst == int'(cfg.rd_wait) + 1, $sformatf(
          "worst wait behind a read %0d, expected rd_wait + 1", worst));
    $display("wait: read in flight, worst %0d, bound %0d", worst, cfg.rd_wait + 1);
    wait_clients_idle(2000);
    for (int i = 1; i < strobe_cycles.size(); i++) begin
      check(strobe_cycles[i] - strobe_cycles[i-1] > longint'(cfg.rd_wait), "strobes too close");
    end
  endtask

  task automatic test_votes();
    codeword_t noise[$];
    maddr_t    addr;
    $display("test: votes of 3 and 5");
    addr = line_addr(70, 5);
    u_stub.noise_addr = addr;

    // two reads disagree on different bits, majority clean up to the code flip
    noise = '{codeword_t'(1) << 3, codeword_t'(1) << 7, '0};
    u_stub.noise_masks = noise;
    u_bist.send(addr, 8'd100, VOTE_3, expect_read(addr, 8'd100, noise));
    wait_clients_idle(2000);

    // one bit flipped in two of five reads stays out of the vote
    noise = '{
        codeword_t'(1) << 5,
        codeword_t'(1) << 6,
        '0,
        codeword_t'(1) << 5,
        codeword_t'(1) << 136
    };
    u_stub.noise_masks = noise;
    u_bist.send(addr, 8'd100, VOTE_5, expect_read(addr, 8'd100, noise));
    wait_clients_idle(2000);

    // three of five win and leave a double error with the code flip
    noise = '{codeword_t'(1) << 9, '0, codeword_t'(1) << 9, codeword_t'(1) << 9, '0};
    u_stub.noise_masks = noise;
    u_bist.send(addr, 8'd100, VOTE_5, expect_read(addr, 8'd100, noise));
    wait_clients_idle(2000);

    // vote 3 at nominal, several in a row
    noise = '{'0, '0, '0};
    for (int i = 0; i < 3; i++) begin
      u_test.send(line_addr(71, i), cfg.nominal_ref, VOTE_3, expect_read(
                  line_addr(71, i), cfg.nominal_ref, noise));
    end
    wait_clients_idle(2000);
    u_stub.noise_masks.delete();
  endtask

  task automatic test_held_behind_client();
    longint unsigned start;
    int unsigned     bound;
    $display("test: held host read behind client reads at another code");
    for (int i = 0; i < 6; i++) begin
      client_read("bist", line_addr(80, i), 8'd90, VOTE_1);
    end
    wait (macro.ref_code == 8'd90);
    wait (u_bist.accepted != 0);
    @(posedge clk);
    start = cycle;
    host_read_check(line_addr(81, 3), 1'b0, r);
    bound = int'(cfg.rd_wait) + 2 + settle_span();
    check(r.wait_strobe <= int'(bound), $sformatf(
          "held host read waited %0d cycles, bound %0d", r.wait_strobe, bound));
    $display("wait: code not nominal, %0d, bound %0d", r.wait_strobe, bound);
    wait_clients_idle(4000);
  endtask

  task automatic test_starvation();
    int unsigned host_reads = 0;
    int unsigned last_responses;
    int unsigned between = 0;
    int unsigned most = 0;
    int          worst_wait = 0;
    int unsigned bound;
    $display("test: starvation bound under repeated host reads");
    cfg.preempt_limit = 4'd2;
    last_responses = u_bist.responses;
    for (int i = 0; i < 4; i++) begin
      client_read("bist", line_addr(90, i), 8'd70, VOTE_1);
    end
    while (!u_bist.idle()) begin
      host_read_check(line_addr(91, host_reads % 8), 1'b0, r);
      host_reads++;
      if (r.wait_strobe > worst_wait) worst_wait = r.wait_strobe;
      if (u_bist.responses != last_responses) begin
        last_responses = u_bist.responses;
        if (between > most) most = between;
        between = 0;
      end
      between++;
      check(host_reads < 200, "client starved by host reads");
      if (host_reads >= 200) break;
      wait_cycles(1);
    end
    check(most <= 3, $sformatf("%0d host reads between client reads, bound 3", most));
    check(most >= 2, "host never preempted the client, bound not exercised");
    // a read in flight, a settle at the client code, its read, a settle back
    bound = 2 * settle_span() + 2 * (int'(cfg.rd_wait) + 1) + 2;
    check(worst_wait <= int'(bound), $sformatf(
          "host waited %0d cycles, bound %0d", worst_wait, bound));
    $display("wait: client preempted, worst %0d, bound %0d", worst_wait, bound);
    wait_clients_idle(4000);
  endtask

  // Margin case with a limit of 0: the bank settles in 12 cycles and reads
  // with RD_WAIT 3, and the BIST client keeps a queue of reads at the code
  // given while held host reads arrive at several offsets of its reads.
  task automatic preempt_zero_run(input ref_t code, input vote_e votes, input int unsigned psect);
    int unsigned reads;
    int unsigned first;
    int          bound;
    int          worst = 0;
    reads = (votes == VOTE_5) ? 5 : (votes == VOTE_3) ? 3 : 1;
    bound = 2 * settle_span() + int'(reads) * (int'(cfg.rd_wait) + 1) + int'(cfg.rd_wait) + 3;
    first = u_bist.accepted;
    for (int i = 0; i < 48; i++) begin
      client_read("bist", line_addr(psect, i), code, votes);
    end
    wait (u_bist.accepted > first + 1);
    host_turns_most   = 0;
    bist_in_wait_most = 0;

    for (int i = 0; i < 10; i++) begin
      host_read_check(line_addr(psect + 1, i), 1'b0, r);
      if (r.wait_strobe > worst) worst = r.wait_strobe;
      wait_cycles(i % 4);
    end
    check(!u_bist.idle(), "BIST queue ran dry under the host reads");
    check(worst <= bound, $sformatf(
          "code %0d, %0d votes: host waited %0d cycles, bound %0d", code, reads, worst, bound));
    check(bist_in_wait_most <= 1, $sformatf(
          "code %0d, %0d votes: %0d BIST requests ended while one host read waited",
          code, reads, bist_in_wait_most));
    check(bist_in_wait_most >= 1, "no host read waited behind a BIST request");
    check(host_turns_most <= 1, $sformatf(
          "code %0d, %0d votes: %0d host reads between two BIST requests, bound 1",
          code, reads, host_turns_most));
    $display("wait: limit 0, code %0d, %0d votes, worst %0d, bound %0d", code, reads, worst, bound);
    wait_clients_idle(8000);
  endtask

  task automatic test_preempt_zero();
    int unsigned settle_saved;
    $display("test: host reads behind lower clients with PREEMPT_LIMIT 0");
    settle_saved         = u_stub.settle_cycles;
    u_stub.settle_cycles = 12;
    cfg.rd_wait          = 5'd3;
    cfg.preempt_limit    = 4'd0;
    u_stub.noise_masks.delete();
    preempt_zero_run(cfg.nominal_ref, VOTE_1, 110);
    preempt_zero_run(8'd70, VOTE_1, 112);
    preempt_zero_run(cfg.nominal_ref, VOTE_3, 114);
    preempt_zero_run(8'd70, VOTE_3, 116);
    cfg.preempt_limit    = PREEMPT_LIMIT_RESET;
    cfg.rd_wait          = RD_WAIT_RESET;
    u_stub.settle_cycles = settle_saved;
  endtask

  task automatic test_settle_rules();
    longint unsigned change_at;
    int unsigned     first_stale;
    int unsigned     first_rises;
    $display("test: settle rules");

    // settle-done left high for three cycles after every change
    u_stub.drop_delay = 3;
    for (int i = 0; i < 3; i++) begin
      client_read("bist", line_addr(100, i), 8'd60 + 8'(i), VOTE_1);
      wait_clients_idle(4000);
    end

    // a change aborted near its own settle-done rise, also with no minimum
    // settle time, so only the blanking keeps the stale rise out
    first_stale = u_stub.stale_changes;
    first_rises = u_stub.stale_rises;
    for (int pass = 0; pass < 2; pass++) begin
      cfg.settle_min = (pass == 0) ? 12'd8 : 12'd1;
      for (int offset = -6; offset <= 2; offset++) begin
        client_read("bist", line_addr(101, offset + 6), 8'd50, VOTE_1);
        wait (macro.ref_code == 8'd50);
        #0.5;
        change_at = u_stub.change_cycle;
        while (longint'(u_stub.cycle) + 2 < longint'(change_at + u_stub.settle_cycles) + offset) begin
          @(posedge clk);
        end
        host_read_check(line_addr(102, offset + 6), 1'b0, r);
        wait_clients_idle(4000);
      end
    end
    cfg.settle_min = 12'd8;
    check(u_stub.stale_changes - first_stale >= 2, $sformatf(
          "only %0d changes met a stale settle-done", u_stub.stale_changes - first_stale));
    check(u_stub.stale_rises - first_rises >= 2, $sformatf(
          "only %0d aborted codes rose after the change", u_stub.stale_rises - first_rises));

    // settle-done dropping later than the blanking, so only the low-then-high
    // rule keeps the old high out
    u_stub.drop_delay = 10;
    for (int i = 0; i < 2; i++) begin
      client_read("bist", line_addr(104, i), 8'd64 + 8'(i), VOTE_1);
      wait_clients_idle(4000);
    end
    u_stub.drop_delay  = 0;

    // a code that never settles times out and returns to nominal
    cfg.settle_timeout = 16'd300;
    u_stub.stuck_code  = 33;
    u_bist.send(line_addr(103, 0), 8'd33, VOTE_3, expect_status(RSP_SETTLE_TIMEOUT));
    wait_clients_idle(2000);
    check(macro.ref_code == cfg.nominal_ref, "code did not return to nominal after a time-out");
    host_wait_fast_ok(400);
    host_read_check(line_addr(103, 1), 1'b1, r);
    client_read("bist", line_addr(103, 2), cfg.nominal_ref, VOTE_1);
    wait_clients_idle(2000);
    u_stub.stuck_code  = -1;
    cfg.settle_timeout = SETTLE_TIMEOUT_RESET;
  endtask

  task automatic test_hv_timeout();
    pe_status_e      status;
    longint unsigned hv_rise;
    longint unsigned hv_length;
    int unsigned     first_segments;
    $display("test: HV time-out");
    u_stub.hv_never = 1;
    cfg.hv_timeout  = 16'd200;
    first_segments  = erase_segments.size();
    fork
      pe_issue(ISSUER_USER, PE_ERASE, line_addr(20, 0), '0, 20000, status);
      begin
        wait (macro.hv_req);
        hv_rise = cycle;
        wait (!macro.hv_req);
        hv_length = cycle - hv_rise;
      end
    join
    check(hv_length >= cfg.hv_timeout && hv_length <= cfg.hv_timeout + 3, $sformatf(
          "HV request held %0d cycles, time-out %0d", hv_length, cfg.hv_timeout));
    check(status == PE_HV_TIMEOUT, $sformatf("erase ended %s, expected HV time-out", status.name()
          ));
    check(erase_segments.size() == first_segments && !macro.erase_en, "pulse without HV ready");
    wait_cycles(2);
    check(!macro.hv_req, "HV request left high after the time-out");
    u_stub.hv_never = 0;
    cfg.hv_timeout  = HV_TIMEOUT_RESET;
  endtask

  task automatic test_erase_suspend();
    pe_status_e  status;
    int unsigned first;
    int unsigned resumed_length;
    $display("test: erase suspend and resume");
    cfg.erase_pulse      = 20'd3000;
    cfg.resume_min       = 20'd400;
    cfg.suspend_cycles   = 8'd16;
    cfg.erase_max_pulses = 8'd2;
    first                = erase_segments.size();
    erase_total          = 0;
    erase_gaps.delete();
    erase_psect      = 21;
    erase_wrong_addr = 0;
    fork
      pe_issue(ISSUER_USER, PE_ERASE, line_addr(21, 0), '0, 60000, status);
      begin
        wait (macro.erase_en);
        wait_cycles(500);
        host_read_check(line_addr(22, 1), 1'b0, r);
        check(r.wait_strobe >= int'(cfg.suspend_cycles), "host read inside the suspend wait");
        check(r.wait_strobe <= int'(cfg.suspend_cycles) + 3, $sformatf(
              "suspend took %0d cycles", r.wait_strobe));
        $display("wait: erase suspend, %0d, bound %0d", r.wait_strobe, cfg.suspend_cycles + 3);
        wait (macro.erase_en);
        wait_cycles(2);
        host_read_check(line_addr(22, 2), 1'b0, r);
        check(r.wait_strobe >= int'(cfg.resume_min), "resumed pulse suspended before resume_min");
        check(r.wait_strobe <= int'(cfg.resume_min + cfg.suspend_cycles) + 2, $sformatf(
              "host waited %0d cycles in a resumed segment", r.wait_strobe));
        $display("wait: resumed erase, %0d, bound %0d", r.wait_strobe,
                 cfg.resume_min + cfg.suspend_cycles + 2);
      end
    join
    check(status == PE_OK, $sformatf("erase ended %s", status.name()));
    check(erase_segments.size() - first >= 3, "erase pulse was not suspended twice");
    check(erase_total == cfg.erase_pulse, $sformatf(
          "erase enable %0d cycles, expected %0d", erase_total, cfg.erase_pulse));
    if (erase_segments.size() - first >= 3) begin
      resumed_length = erase_segments[first+1];
      check(resumed_length >= cfg.resume_min, "resumed segment shorter than resume_min");
    end
    foreach (erase_gaps[i]) begin
      check(erase_gaps[i] > cfg.suspend_cycles, "erase resumed within the suspend wait");
    end
    check(missed_invalidates == 0, "pulse start without line buffer invalidate");
    check(erase_wrong_addr == 0, $sformatf(
          "erase enable with a wrong sector address in %0d cycles", erase_wrong_addr));
  endtask

  task automatic test_program_no_suspend();
    pe_status_e  status;
    line_t       data;
    int unsigned first;
    $display("test: program pulse runs to its end under host reads");
    cfg.prog_pulse = 20'd200;
    data = {32'h0F0F_1234, 32'hFFFF_0000, 32'hA5A5_5A5A, 32'h0000_FFFF};
    first = prog_segments.size();
    fork
      pe_issue(ISSUER_USER, PE_PROG, line_addr(21, 3), data, 20000, status);
      begin
        wait (macro.prog_en);
        wait_cycles(10);
        host_read_check(line_addr(22, 5), 1'b0, r);
        check(r.wait_strobe >= 190, "host read went in during a program pulse");
        check(r.issue_cycle == prog_fall_cycle, $sformatf(
              "host read issued %0d cycles after the program pulse", r.issue_cycle - prog_fall_cycle
              ));
        $display("wait: program pulse, %0d, issued as the pulse ended", r.wait_strobe);
      end
    join
    check(status == PE_OK, $sformatf("program ended %s", status.name()));
    check(prog_segments.size() > first, "no program pulse");
    for (int i = first; i < prog_segments.size(); i++) begin
      check(prog_segments[i] == cfg.prog_pulse, "program pulse cut short");
    end
    host_wait_fast_ok(400);
    host_read(line_addr(21, 3), r);
    check(r.data == data && !r.single && !r.double_error, "programmed line reads back wrong");
    check(missed_invalidates == 0, "pulse start without line buffer invalidate");
  endtask

  task automatic test_reset_and_ready();
    $display("test: reset under traffic and a bank that is not ready");
    for (int i = 0; i < 12; i++) begin
      client_read("bist", line_addr(110, i), 8'd75, VOTE_1);
    end
    wait (strobe_cycles.size() != 0 && macro.ref_code == 8'd75 && macro.rd_strobe);
    wait_cycles(3);
    apply_reset(3);
    @(posedge clk);
    check(!macro.rd_strobe && !macro.prog_en && !macro.erase_en && !macro.hv_req,
          "pins not low after reset");
    host_read_check(line_addr(111, 1), 1'b0, r);

    // not ready: the host waits while clients go ahead
    ready <= 1'b0;
    wait_cycles(2);
    fork
      host_read_check(line_addr(112, 1), 1'b0, r);
      begin
        for (int i = 0; i < 3; i++) client_read("rec", line_addr(113, i), cfg.nominal_ref, VOTE_1);
        wait_clients_idle(2000);
        check(host.req_valid, "host read served while the bank was not ready");
        ready <= 1'b1;
      end
    join
    check(r.issue_cycle == ready_rise_cycle, $sformatf(
          "held read issued %0d cycles after ready rose", r.issue_cycle - ready_rise_cycle));
    $display("wait: bank not ready, issued %0d cycles after ready",
             r.issue_cycle - ready_rise_cycle);
  endtask

  task automatic test_pe_issuers();
    pe_status_e  status;
    pe_status_e  statuses  [ISSUERS];
    line_t       data      [ISSUERS];
    int unsigned first_done[ISSUERS];
    $display("test: program and erase issuers");
    cfg.erase_pulse = 20'd1000;
    cfg.prog_pulse  = 20'd64;
    for (int i = 0; i < ISSUERS; i++) begin
      data[i]       = {32'h1357_9BDF ^ 32'(i), 32'hFFFF_0F0F, 32'(i) << 8, 32'h8000_0001};
      first_done[i] = done_count[i];
    end

    // each issuer alone, results only on its own port
    erase_psect = 24;
    pe_issue(ISSUER_REPAIR, PE_ERASE, line_addr(24, 0), '0, 40000, status);
    check(status == PE_OK, $sformatf("repair erase ended %s", status.name()));
    pe_issue(ISSUER_REC, PE_PROG, line_addr(25, 0), '1, 20000, status);
    check(status == PE_NOT_BLANK, $sformatf("record program of a used line ended %s", status.name()
          ));
    pe_issue(ISSUER_USER, PE_PROG, line_addr(24, 8), data[0], 20000, status);
    check(status == PE_OK, $sformatf("user program ended %s", status.name()));

    // all three at once are taken in priority order
    fork
      pe_issue(ISSUER_REC, PE_PROG, line_addr(24, 1), data[0], 20000, statuses[ISSUER_REC]);
      pe_issue(ISSUER_REPAIR, PE_PROG, line_addr(24, 2), data[1], 20000, statuses[ISSUER_REPAIR]);
      pe_issue(ISSUER_USER, PE_PROG, line_addr(24, 3), data[2], 20000, statuses[ISSUER_USER]);
    join

    // the monitor counts the last done on the same edge that ends the join
    wait_cycles(1);
    for (int i = 0; i < ISSUERS; i++) begin
      check(statuses[i] == PE_OK, $sformatf(
            "%s program ended %s", issuer_name[i], statuses[i].name()));
      check(done_count[i] - first_done[i] == 2, $sformatf(
            "%s saw %0d done pulses for two commands", issuer_name[i], done_count[i] - first_done[i]
            ));
    end
    check(
        done_cycle[ISSUER_REC] < done_cycle[ISSUER_REPAIR] &&
          done_cycle[ISSUER_REPAIR] < done_cycle[ISSUER_USER],
        "commands did not run in issuer priority order");

    host_wait_fast_ok(400);
    for (int i = 0; i < ISSUERS; i++) begin
      host_read(line_addr(24, 1 + i), r);
      check(r.data == data[i] && !r.single && !r.double_error, $sformatf(
            "line programmed by %s reads back wrong", issuer_name[i]));
    end
    check(owner_errors == 0, "program and erase results reached the wrong issuer");
  endtask

  task automatic test_hv_lost();
    pe_status_e      status;
    int unsigned     first_rsp;
    int unsigned     enable_after;
    longint unsigned lost_at;
    line_t           data;
    $display("test: HV ready lost under a pulse");
    cfg.prog_pulse  = 20'd200;
    cfg.erase_pulse = 20'd1000;
    cfg.hv_timeout  = 16'd100;
    data            = {32'hC0DE_0001, 32'h0000_FFFF, 32'h5555_AAAA, 32'h0F0F_F0F0};

    // program pulse: enable falls with HV ready, the command ends at once
    fork
      pe_issue(ISSUER_USER, PE_PROG, line_addr(24, 10), data, 4000, status);
      begin
        wait (macro.prog_en);
        wait_cycles(30);
        first_rsp = pe_rsp_status.size();
        u_stub.hv_lost = 1;
        #0.5;
        check(!macro.prog_en && !macro.hv_ready, "program enable high in the cycle HV ready fell");
        @(posedge clk);
        #0.5;
        check(!macro.prog_en, "program enable high on the edge after HV ready fell");
      end
    join
    check(status == PE_HV_TIMEOUT, $sformatf("program ended %s, expected HV time-out", status.name()
          ));
    check(pe_rsp_status.size() == first_rsp + 1, $sformatf(
          "%0d engine responses after HV loss, expected 1", pe_rsp_status.size() - first_rsp));
    if (pe_rsp_status.size() > first_rsp) begin
      check(pe_rsp_status[first_rsp] == RSP_HV_TIMEOUT, $sformatf(
            "pulse response %s, expected HV time-out", pe_rsp_status[first_rsp].name()));
    end
    wait_cycles(2);
    check(!macro.hv_req, "HV request left high after the command ended");
    u_stub.hv_lost = 0;

    // the line takes a full program afterwards
    pe_issue(ISSUER_USER, PE_PROG, line_addr(24, 10), data, 20000, status);
    check(status == PE_OK, $sformatf("program after HV loss ended %s", status.name()));
    host_wait_fast_ok(400);
    host_read(line_addr(24, 10), r);
    check(r.data == data && !r.single && !r.double_error, "line reads back wrong after HV loss");

    // erase pulse
    erase_psect = 27;
    fork
      pe_issue(ISSUER_REC, PE_ERASE, line_addr(27, 0), '0, 4000, status);
      begin
        wait (macro.erase_en);
        wait_cycles(50);
        first_rsp = pe_rsp_status.size();
        u_stub.hv_lost = 1;
        #0.5;
        check(!macro.erase_en && !macro.hv_ready, "erase enable high in the cycle HV ready fell");
        @(posedge clk);
        #0.5;
        check(!macro.erase_en, "erase enable high on the edge after HV ready fell");
      end
    join
    check(status == PE_HV_TIMEOUT, $sformatf("erase ended %s, expected HV time-out", status.name()
          ));
    check(
        pe_rsp_status.size() == first_rsp + 1 && pe_rsp_status[pe_rsp_status.size()-1] ==
          RSP_HV_TIMEOUT,
        "erase pulse response is not a single HV time-out");
    wait_cycles(2);
    check(!macro.hv_req, "HV request left high after the erase ended");
    u_stub.hv_lost = 0;

    // HV lost while the erase is suspended for a host read: no resume, the
    // wait for HV ready times out
    erase_psect    = 28;
    enable_after   = 0;
    lost_at        = 0;
    fork
      pe_issue(ISSUER_USER, PE_ERASE, line_addr(28, 0), '0, 4000, status);
      begin
        wait (macro.erase_en);
        wait_cycles(100);
        fork
          host_read_check(line_addr(29, 4), 1'b0, r);
          begin
            wait (host.req_ready);
            @(posedge clk);
            first_rsp      = pe_rsp_status.size();
            u_stub.hv_lost = 1;
            lost_at        = cycle;
            while (macro.hv_req) begin
              @(posedge clk);
              if (macro.erase_en) enable_after++;
            end
            check(cycle - lost_at <= longint'(cfg.hv_timeout) + 4, $sformatf(
                  "HV request dropped %0d cycles after HV loss, time-out %0d",
                  cycle - lost_at,
                  cfg.hv_timeout
                  ));
          end
        join
      end
    join
    check(status == PE_HV_TIMEOUT, $sformatf(
          "suspended erase ended %s, expected HV time-out", status.name()));
    check(enable_after == 0, "erase resumed without HV ready");
    check(
        pe_rsp_status.size() == first_rsp + 1 && pe_rsp_status[pe_rsp_status.size()-1] ==
          RSP_HV_TIMEOUT,
        "suspended erase response is not a single HV time-out");
    u_stub.hv_lost = 0;
    cfg.hv_timeout = HV_TIMEOUT_RESET;
    check(owner_errors == 0, "program and erase results reached the wrong issuer");
  endtask

  task automatic test_nominal_change();
    ref_t old_nominal;
    ref_t new_nominal;
    int   bound;
    $display("test: NOMINAL_REF written in a host address phase");
    old_nominal = cfg.nominal_ref;
    new_nominal = old_nominal - 8'd4;
    host_wait_fast_ok(400);
    wait_cycles(3);

    // The write edge opens the address phase and sets the change-pending
    // flag, and the trim unit loads the code on the next edge.
    code_pending <= 1'b1;
    fork
      begin
        @(posedge clk);
        code_pending    <= 1'b0;
        cfg.nominal_ref <= new_nominal;
      end
      host_read_check(line_addr(30, 7), 1'b0, r);
    join
    bound = settle_span() + 3;
    check(u_stub.strobe_code == new_nominal, $sformatf(
          "host strobe at code %0d, new nominal %0d", u_stub.strobe_code, new_nominal));
    check(u_stub.strobe_cycle >= u_stub.change_cycle + u_stub.settle_cycles,
          "host strobe before the new nominal settled");
    check(r.wait_strobe <= bound, $sformatf(
          "host waited %0d cycles for the new nominal, bound %0d", r.wait_strobe, bound));
    host_wait_fast_ok(400);
    host_read_check(line_addr(30, 8), 1'b1, r);
    check(u_stub.strobe_code == new_nominal, "fast read not at the new nominal");

    // an idle bank drops fast_ok in the cycle after the write edge and follows it
    @(posedge clk);
    code_pending <= 1'b1;
    #0.5;
    check(!host.fast_ok, "fast_ok high in the cycle after the NOMINAL_REF write edge");
    @(posedge clk);
    code_pending    <= 1'b0;
    cfg.nominal_ref <= old_nominal;
    #0.5;
    check(!host.fast_ok, "fast_ok high in the cycle the new NOMINAL_REF loaded");
    wait_cycles(4);
    check(macro.ref_code == old_nominal, "idle bank did not move to the new nominal");
    host_wait_fast_ok(400);
    host_read_check(line_addr(30, 9), 1'b1, r);
    check(u_stub.strobe_code == old_nominal, "fast read not at the restored nominal");
  endtask

  // A NOMINAL_REF write edge at the end of a fast read's address phase. An
  // untrimmed bank sees the register change on that edge and a trimmed bank
  // sees its effective code change one edge later, and the read is strobed at
  // the old code in both. A read whose address phase follows the edge waits
  // for the new code. The stored lines read the same at any code.
  task automatic test_nominal_write_edge();
    ref_t   old_nominal;
    ref_t   new_nominal;
    maddr_t addr;
    line_t  data;
    $display("test: NOMINAL_REF write edge at the end of a host address phase");
    old_nominal = cfg.nominal_ref;
    for (int trimmed = 0; trimmed < 2; trimmed++) begin
      new_nominal = old_nominal + 8'(4 + trimmed);
      addr        = line_addr(32, 2 * trimmed);
      data        = {4{32'hC0DE_0000 | 32'(trimmed)}};
      host_wait_fast_ok(400);
      u_stub.programmed[int'(addr)] = ecc_encode(data);
      wait_cycles(3);

      // write edge at the end of the address phase
      fork
        host_read(addr, r);
        begin
          @(posedge clk);
          code_pending <= 1'b1;
          if (!trimmed) cfg.nominal_ref <= new_nominal;
          @(posedge clk);
          code_pending    <= 1'b0;
          cfg.nominal_ref <= new_nominal;
        end
      join
      check(r.fast && r.wait_strobe == 0, $sformatf(
            "read ending on the write edge not strobed in cycle 1, trimmed %0d", trimmed));
      check(u_stub.strobe_addr == addr && u_stub.strobe_code == old_nominal, $sformatf(
            "read ending on the write edge strobed at code %0d, old nominal %0d, trimmed %0d",
            u_stub.strobe_code,
            old_nominal,
            trimmed
            ));
      check(!r.single && !r.double_error && r.data == data, $sformatf(
            "read ending on the write edge returned wrong data or flags, trimmed %0d", trimmed));

      // write edge at the start of the address phase, back to the old code
      host_wait_fast_ok(400);
      wait_cycles(3);
      code_pending <= 1'b1;
      if (!trimmed) cfg.nominal_ref <= old_nominal;
      fork
        host_read_check(line_addr(32, 2 * trimmed + 1), 1'b0, r);
        begin
          @(posedge clk);
          code_pending    <= 1'b0;
          cfg.nominal_ref <= old_nominal;
        end
      join
      check(u_stub.strobe_code == old_nominal, $sformatf(
            "read after the write edge strobed at code %0d, new nominal %0d, trimmed %0d",
            u_stub.strobe_code,
            old_nominal,
            trimmed
            ));
      check(u_stub.strobe_cycle >= u_stub.change_cycle + u_stub.settle_cycles, $sformatf(
            "read after the write edge strobed before the new nominal settled, trimmed %0d", trimmed
            ));
    end
    host_wait_fast_ok(400);
  endtask

  // A lone settle-done high in cycle 4 or 5 of a new code, after lows in
  // the blanking only, must not settle it. From cycle 6 on such a high
  // follows a low past the blanking and is a valid settle. A registered pin once judged by the
  // cycle it was used in took the low of cycle 4 and this high, and strobed
  // a host read before the nominal code had settled.
  task automatic test_settle_blip();
    ref_t old_nominal;
    $display("test: lone settle-done high after the blanking");
    old_nominal       = cfg.nominal_ref;
    cfg.settle_min    = 12'd1;
    u_stub.drop_delay = 1;
    for (int blip = 4; blip <= 5; blip++) begin
      u_stub.blip_cycle = blip;
      host_wait_fast_ok(400);
      cfg.nominal_ref <= old_nominal + 8'(blip);
      host_read_check(line_addr(31, blip), 1'b0, r);
      check(u_stub.strobe_cycle >= u_stub.change_cycle + u_stub.settle_cycles, $sformatf(
            "host strobe before the nominal settled, blip in cycle %0d", blip));
      client_read("bist", line_addr(31, 16 + blip), 8'd40, VOTE_1);
      wait_clients_idle(4000);
    end
    u_stub.blip_cycle = 0;
    u_stub.drop_delay = 0;
    cfg.settle_min    = 12'd8;
    cfg.nominal_ref   = old_nominal;
    host_wait_fast_ok(400);
  endtask

  // ---------------------------------------------------------------------------
  // BCH mode: pair stores and expected values
  // ---------------------------------------------------------------------------
  typedef cbr_bch_pkg::pair_code_t pair_code_t;
  typedef cbr_bch_pkg::pair_data_t pair_data_t;
  typedef cbr_ref_bch_pkg::ref_bch_result_t bch_result_t;

  function automatic maddr_t even_line(input maddr_t addr);
    maddr_t even;
    even         = addr;
    even.line[0] = 1'b0;
    return even;
  endfunction

  function automatic maddr_t odd_line(input maddr_t addr);
    maddr_t odd;
    odd         = addr;
    odd.line[0] = 1'b1;
    return odd;
  endfunction

  function automatic pair_data_t pair_data(input maddr_t addr);
    pair_data_t data;
    for (int w = 0; w < 8; w++) begin
      data[w*32+:32] = (32'(addr) + 32'(w)) * 32'h9E37_79B1 ^ 32'hC3A5_5A3C;
    end
    return data;
  endfunction

  // n cells flipped, spread over both lines of the pair
  function automatic pair_code_t error_pattern(input int unsigned count, input int unsigned salt);
    pair_code_t pattern;
    pattern = '0;
    for (int i = 0; i < int'(count); i++) begin
      pattern[i%2][(salt*7+i*53)%CODE_W] = 1'b1;
    end
    return pattern;
  endfunction

  // stores the pair of line 2k at addr, encoded by the reference, with errors
  task automatic store_pair(input maddr_t addr, input pair_code_t errors);
    pair_code_t code;
    code = cbr_ref_bch_pkg::ref_bch_encode(pair_data(even_line(addr))) ^ errors;
    u_stub.programmed[int'(even_line(addr))] = code[0];
    u_stub.programmed[int'(odd_line(addr))] = code[1];
  endtask

  function automatic pair_code_t stored_pair(input maddr_t addr);
    pair_code_t pair;
    pair[0] = u_stub.cells(even_line(addr));
    pair[1] = u_stub.cells(odd_line(addr));
    return pair;
  endfunction

  // expected client response of a pair, votes taken per line by the bench
  function automatic expect_t expect_pair(input maddr_t addr, input codeword_t noise_lo[$],
                                          input codeword_t noise_hi[$]);
    expect_t     exp;
    pair_code_t  voted;
    bch_result_t ref_result;
    for (int line = 0; line < 2; line++) begin
      codeword_t cells;
      cells = line == 0 ? u_stub.cells(even_line(addr)) : u_stub.cells(odd_line(addr));
      for (int b = 0; b < CODE_W; b++) begin
        int unsigned count = 0;
        int unsigned reads;
        reads = (line == 0) ? noise_lo.size() : noise_hi.size();
        for (int i = 0; i < int'(reads); i++) begin
          count += int'(cells[b] ^ (line == 0 ? noise_lo[i][b] : noise_hi[i][b]));
        end
        voted[line][b] = (2 * count > reads);
      end
    end
    ref_result       = cbr_ref_bch_pkg::ref_bch_decode(voted);
    exp.status       = RSP_OK;
    exp.check_cells  = 1'b0;
    exp.raw          = '0;
    exp.voted        = voted[0];
    exp.check_data   = 1'b0;
    exp.data         = ref_result.code[0][DATA_W-1:0];
    exp.single       = ref_result.corrected != 0;
    exp.double_error = ref_result.uncorrectable;
    exp.check_pair   = 1'b1;
    exp.raw_line     = 1'b0;
    exp.code         = ref_result.code[0];
    exp.voted_hi     = voted[1];
    exp.code_hi      = ref_result.code[1];
    exp.data_hi      = ref_result.code[1][DATA_W-1:0];
    exp.bits         = ref_result.corrected;
    exp.s1           = ref_result.s1;
    exp.s3           = ref_result.s3;
    return exp;
  endfunction

  typedef struct {
    bit         fast;
    int         issue;
    int         strobe_at[$];
    maddr_t     strobe_addr[$];
    ref_t       strobe_code[$];
    int         flag_at;
    int         data_at;
    int         length;
    bit         single;
    bit         double_error;
    logic [1:0] bits;
    logic [8:0] s1;
    logic [8:0] s3;
    line_t      data;
    bit         req_error;
    int         pulse_at;
  } pair_result_t;

  // cycles from the strobe to the capture, RD_WAIT 0 acting as 1
  function automatic int read_span();
    return (cfg.rd_wait == 0) ? 1 : int'(cfg.rd_wait);
  endfunction

  // Strobe spacing of the reads of a pair. With RD_WAIT below 2 the capture
  // is in the strobe cycle and the next strobe needs a low cycle first.
  function automatic int pair_spacing();
    return (read_span() < 2) ? 2 : read_span();
  endfunction

  // One host transfer in BCH mode, with every strobe of the data phase. The
  // held read is given move_psect after its issue, as the port's CAM lookup
  // would after a swap, so the second strobe shows which sector it used.
  task automatic host_pair_read(input maddr_t addr, input int move_psect,
                                output pair_result_t result);
    int issue;
    addr_phase <= 1'b1;
    phase_addr <= addr;
    @(posedge clk);
    result.fast      = host.fast_ok;
    result.flag_at   = -1;
    result.data_at   = -1;
    result.req_error = 1'b0;
    result.pulse_at  = -1;
    result.strobe_at.delete();
    result.strobe_addr.delete();
    result.strobe_code.delete();
    addr_phase <= 1'b0;
    issue = result.fast ? 0 : -1;
    if (!result.fast) begin
      host.req_valid <= 1'b1;
      host.req_addr  <= addr;
    end
    for (int k = 1; k < READ_LIMIT; k++) begin
      @(posedge clk);
      if (issue < 0 && host.req_valid && host.req_ready) begin
        issue = k;
        host.req_valid <= 1'b0;
        if (move_psect >= 0) host.req_addr <= line_addr(move_psect, addr.line);
      end
      if (macro.rd_strobe && issue >= 0 && k > issue) begin
        result.strobe_at.push_back(k);
        result.strobe_addr.push_back(macro.addr);
        result.strobe_code.push_back(macro.ref_code);
      end
      if (result.strobe_at.size() != 0 && result.pulse_at < 0 && (macro.erase_en || macro.prog_en)) begin
        result.pulse_at = k;
      end
      if (issue >= 0 && host.req_error) begin
        result.req_error = 1'b1;
        result.length    = k + 2;
        break;
      end
      if (host.flag_valid) begin
        result.flag_at      = k;
        result.single       = host.flag_single;
        result.double_error = host.flag_double;
        result.bits         = host.flag_bits;
        result.s1           = host.flag_syndrome;
        result.s3           = host.flag_s3;
      end
      if (host.data_valid) begin
        result.data_at = k;
        result.data    = host.data;
        break;
      end
    end
    result.issue = issue;
    if (!result.req_error) result.length = result.data_at + 1;
    check(issue >= 0 && (result.data_at > 0 || result.req_error), "host pair read not served");
  endtask

  // Checks a served host pair: two strobes on lines 2k and 2k + 1 of one
  // sector, flags one cycle ahead of the data, outcome of the reference.
  task automatic check_host_pair(input maddr_t addr, input pair_result_t r, input int psect,
                                 input pair_code_t pair, input string what);
    bch_result_t ref_result;
    ref_result = cbr_ref_bch_pkg::ref_bch_decode(pair);
    check(r.strobe_at.size() == 2, $sformatf(
          "%s: %0d strobes in the data phase, expected 2", what, r.strobe_at.size()));
    if (r.strobe_at.size() != 2) return;
    check(r.strobe_at[0] == r.issue + 1, $sformatf(
          "%s: first strobe in cycle %0d after issue %0d", what, r.strobe_at[0], r.issue));
    check(r.strobe_addr[0] == line_addr(psect, addr.line & ~9'd1) && r.strobe_addr[1] == line_addr(
          psect, addr.line | 9'd1), $sformatf(
          "%s: strobes at %h and %h", what, r.strobe_addr[0], r.strobe_addr[1]));
    check(r.strobe_at[1] - r.strobe_at[0] >= pair_spacing(), $sformatf(
          "%s: second strobe %0d cycles after the first", what, r.strobe_at[1] - r.strobe_at[0]));
    check(r.flag_at == r.strobe_at[1] + read_span() + 1, $sformatf(
          "%s: flags in cycle %0d, second strobe in %0d", what, r.flag_at, r.strobe_at[1]));
    check(r.data_at == r.flag_at + 1, $sformatf(
          "%s: data in cycle %0d, flags in %0d", what, r.data_at, r.flag_at));
    check(
        r.double_error == ref_result.uncorrectable && r.bits == ref_result.corrected &&
          r.single == (ref_result.corrected != 0) && r.s1 == ref_result.s1 &&
          r.s3 == ref_result.s3,
        $sformatf(
        "%s: flags double %b bits %0d S1 %h S3 %h, reference %b %0d %h %h",
        what,
        r.double_error,
        r.bits,
        r.s1,
        r.s3,
        ref_result.uncorrectable,
        ref_result.corrected,
        ref_result.s1,
        ref_result.s3
        ));
    if (!ref_result.uncorrectable) begin
      check(r.data == ref_result.code[addr.line[0]][DATA_W-1:0], $sformatf(
            "%s: data of line %0d differs from the reference decode", what, addr.line));
    end
  endtask

  task automatic enter_mode(input ecc_mode_e new_mode);
    apply_reset(5);
    mode <= new_mode;
    wait_cycles(1);
    host_wait_fast_ok(400);
  endtask

  // ---------------------------------------------------------------------------
  // BCH mode tests
  // ---------------------------------------------------------------------------
  pair_result_t pr;
  int           PAIR_WAITS[ 5] = '{11, 4, 2, 1, 0};
  int           CHANGE_AT [10] = '{2, 8, 9, 10, 11, 12, 13, 16, 1, 0};

  task automatic test_pair_host_timing();
    maddr_t addr;
    int     expected;
    $display("test: host pair miss schedule and outcomes");
    foreach (PAIR_WAITS[w]) begin
      cfg.rd_wait = PAIR_WAITS[w];
      for (int errors_in = 0; errors_in <= 3; errors_in++) begin
        for (int line = 0; line < 2; line++) begin
          addr = line_addr(70 + errors_in, 20 + line);
          store_pair(addr, error_pattern(errors_in, 3 * w + line));
          host_wait_fast_ok(400);
          host_pair_read(addr, -1, pr);
          check(pr.fast, "idle bank did not take the host pair on the fast path");
          check_host_pair(addr, pr, 70 + errors_in, stored_pair(addr), $sformatf(
                          "RD_WAIT %0d, %0d errors, line %0d", cfg.rd_wait, errors_in, line));
          expected = (read_span() < 2) ? 7 : 2 * read_span() + 4;
          check(pr.strobe_at.size() == 2 && pr.strobe_at[1] == 1 + pair_spacing(), $sformatf(
                "RD_WAIT %0d: second strobe not in the capture cycle's successor", cfg.rd_wait));
          check(pr.length == expected, $sformatf(
                "RD_WAIT %0d, %0d errors: data phase %0d cycles, expected %0d",
                cfg.rd_wait,
                errors_in,
                pr.length,
                expected
                ));
          wait_cycles(1);
        end
      end
    end
    cfg.rd_wait = RD_WAIT_RESET;

    // a held pair keeps the sector of its first strobe
    client_read("bist", line_addr(PSECT_INFO_BASE, 3), 8'd40, VOTE_1);
    addr = line_addr(74, 41);
    store_pair(addr, error_pattern(1, 5));
    wait_cycles(2);
    host_pair_read(addr, 75, pr);
    check(!pr.fast, "held pair took the fast path");
    check_host_pair(addr, pr, 74, stored_pair(addr), "held pair, CAM moved after issue");
    wait_clients_idle(4000);

    // an information sector stays SECDED in BCH mode
    host_wait_fast_ok(400);
    host_read_check(line_addr(PSECT_INFO_BASE, 7), 1'b1, r);
  endtask

  task automatic test_pair_client_votes();
    maddr_t    addr;
    codeword_t noise_lo[$];
    codeword_t noise_hi[$];
    int unsigned first;
    $display("test: client pairs with 1 and 3 votes");
    for (int votes = 0; votes < 2; votes++) begin
      for (int errors_in = 0; errors_in <= 3; errors_in++) begin
        addr = line_addr(80 + errors_in, 60 + 2 * votes);
        store_pair(addr, error_pattern(errors_in, 11 + votes));
        noise_lo.delete();
        noise_hi.delete();
        for (int i = 0; i < (votes ? 3 : 1); i++) begin
          // one read of each line is disturbed, which three votes outvote
          noise_lo.push_back((votes && i == 1) ? (codeword_t'(1) << (errors_in + 40)) : '0);
          noise_hi.push_back((votes && i == 2) ? (codeword_t'(1) << (errors_in + 90)) : '0);
        end
        u_stub.noise_addr     = even_line(addr);
        u_stub.noise_addr_hi  = odd_line(addr);
        u_stub.noise_masks    = noise_lo;
        u_stub.noise_masks_hi = noise_hi;
        first                 = strobe_cycles.size();
        u_bist.send_pair(addr, cfg.nominal_ref, votes ? VOTE_3 : VOTE_1, expect_pair(
                         addr, noise_lo, noise_hi));
        wait_clients_idle(4000);
        check(
            strobe_cycles.size() - first == (votes ? 6 : 2), $sformatf(
            "client pair of %0d votes made %0d strobes", votes ? 3 : 1, strobe_cycles.size() - first
            ));
        for (int i = first + 1; i < strobe_cycles.size(); i++) begin
          check(strobe_cycles[i] - strobe_cycles[i-1] == longint'(pair_spacing()), $sformatf(
                "client pair strobes %0d cycles apart", strobe_cycles[i] - strobe_cycles[i-1]));
        end
        for (int i = first; i < strobe_cycles.size(); i++) begin
          check(strobe_addrs[i] == ((i - first < (votes ? 3 : 1)) ? even_line(addr) : odd_line(addr
                )), "client pair read the wrong line");
        end
      end
    end
    u_stub.noise_masks.delete();
    u_stub.noise_masks_hi.delete();

    // single raw line of a main sector, and an information sector line
    addr = line_addr(86, 9);
    u_stub.programmed[int'(addr)] = ecc_encode(base_line(addr)) ^ (codeword_t'(1) << 17);
    u_bist.send(addr, cfg.nominal_ref, VOTE_1, expect_raw(addr));
    client_read("bist", line_addr(PSECT_INFO_BASE + 1, 5), cfg.nominal_ref, VOTE_1);
    wait_clients_idle(4000);
  endtask

  function automatic line_t base_line(input maddr_t addr);
    return u_stub.base_data(addr);
  endfunction

  function automatic expect_t expect_raw(input maddr_t addr);
    expect_t exp;
    exp             = expect_status(RSP_OK);
    exp.check_cells = 1'b1;
    exp.raw         = u_stub.cells(addr);
    exp.voted       = u_stub.cells(addr);
    exp.raw_line    = 1'b1;
    return exp;
  endfunction

  // A host miss in every cycle of another client's pair waits for the whole
  // pair and never strobes inside it.
  task automatic test_pair_host_in_client_pair();
    maddr_t      addr;
    maddr_t      host_addr;
    int unsigned first;
    int          span;
    int          worst;
    int          bound;
    int          pair_first;
    int          pair_last;
    codeword_t   clean      [$];
    $display("test: host pair miss in every cycle of a client pair");
    for (int votes = 0; votes < 2; votes++) begin
      worst = 0;
      span  = 2 * (votes ? 3 : 1) * pair_spacing();
      bound = 2 * (votes ? 3 : 1) * (int'(cfg.rd_wait) + 1);
      for (int offset = 0; offset <= span + 1; offset++) begin
        addr      = line_addr(100 + votes, 2 * offset);
        host_addr = line_addr(102, 2 * offset + 1);
        store_pair(addr, error_pattern(offset % 3, offset));
        store_pair(host_addr, error_pattern(1, offset));
        first = strobe_cycles.size();
        clean.delete();
        for (int i = 0; i < (votes ? 3 : 1); i++) clean.push_back('0);
        u_bist.send_pair(addr, cfg.nominal_ref, votes ? VOTE_3 : VOTE_1, expect_pair(
                         addr, clean, clean));
        while (strobe_cycles.size() == first) @(posedge clk);
        wait_cycles(offset);
        host_pair_read(host_addr, -1, pr);
        check_host_pair(host_addr, pr, 102, stored_pair(host_addr), $sformatf(
                        "host in client pair, offset %0d", offset));
        wait_clients_idle(4000);
        pair_first = int'(strobe_cycles[first]);
        pair_last  = int'(strobe_cycles[first+(votes?5 : 1)]);
        for (int i = first; i < strobe_cycles.size(); i++) begin
          if (strobe_addrs[i].psect == PSECT_W'(102) && strobe_addrs[i].line[0] == 1'b0) begin
            check(
                int'(strobe_cycles[i]) < pair_first ||
                  int'(strobe_cycles[i]) > pair_last + read_span() - 1,
                $sformatf(
                "host strobe in cycle %0d inside the client pair %0d..%0d",
                strobe_cycles[i],
                pair_first,
                pair_last + read_span() - 1
                ));
          end
        end
        if (pr.issue > worst) worst = pr.issue;
        check(pr.issue <= bound, $sformatf(
              "host waited %0d cycles behind a client pair, bound %0d", pr.issue, bound));
      end
      $display("wait: client pair of %0d votes in flight, worst %0d, bound %0d", votes ? 3 : 1,
               worst, bound);
    end
  endtask

  // Client pairs with a limit of 0, at the nominal code and away from it:
  // every host pair miss waits for one pair group at most.
  task automatic test_pair_preempt_zero();
    int unsigned  settle_saved;
    int unsigned  first;
    int           bound;
    int           worst;
    ref_t         code;
    maddr_t       addr;
    codeword_t    clean     [$];
    pair_result_t host_only;
    $display("test: host pairs behind client pairs with PREEMPT_LIMIT 0");
    settle_saved         = u_stub.settle_cycles;
    u_stub.settle_cycles = 12;
    cfg.rd_wait          = 5'd3;
    cfg.preempt_limit    = 4'd0;
    u_stub.noise_masks.delete();
    u_stub.noise_masks_hi.delete();
    for (int run = 0; run < 4; run++) begin
      int unsigned votes;
      votes = (run >= 2) ? 3 : 1;
      code  = run[0] ? 8'd70 : cfg.nominal_ref;
      bound = 2 * settle_span() + 2 * int'(votes) * pair_spacing() + int'(cfg.rd_wait) + 4;
      worst = 0;
      clean.delete();
      for (int i = 0; i < int'(votes); i++) clean.push_back('0);
      first = u_bist.accepted;
      for (int i = 0; i < 24; i++) begin
        addr = line_addr(120 + run, 2 * i);
        store_pair(addr, error_pattern(i % 3, i + run));
        u_bist.send_pair(addr, code, votes == 3 ? VOTE_3 : VOTE_1, expect_pair(addr, clean, clean));
      end
      wait (u_bist.accepted > first + 1);
      host_turns_most   = 0;
      bist_in_wait_most = 0;

      for (int i = 0; i < 8; i++) begin
        addr = line_addr(124, 2 * (8 * run + i) + i % 2);
        store_pair(addr, error_pattern(1, i));
        host_pair_read(addr, -1, pr);
        check(!pr.fast, "host pair took the fast path beside a busy client");

        // client strobes may follow the host pair while it is decoded
        host_only = pr;
        host_only.strobe_at.delete();
        host_only.strobe_addr.delete();
        foreach (pr.strobe_at[k]) begin
          if (pr.strobe_addr[k].psect == PSECT_W'(124)) begin
            host_only.strobe_at.push_back(pr.strobe_at[k]);
            host_only.strobe_addr.push_back(pr.strobe_addr[k]);
          end
        end
        check_host_pair(addr, host_only, 124, stored_pair(addr), $sformatf(
                        "limit 0, code %0d, %0d votes, read %0d", code, votes, i));
        if (pr.issue > worst) worst = pr.issue;
        wait_cycles(i % 4);
      end
      check(!u_bist.idle(), "BIST pair queue ran dry under the host reads");
      check(worst <= bound, $sformatf(
            "code %0d, %0d votes: host pair waited %0d cycles, bound %0d", code, votes, worst,
            bound));
      check(bist_in_wait_most <= 1, $sformatf(
            "code %0d, %0d votes: %0d BIST pairs ended while one host read waited", code, votes,
            bist_in_wait_most));
      check(bist_in_wait_most >= 1, "no host pair waited behind a BIST pair");
      check(host_turns_most <= 1, $sformatf(
            "code %0d, %0d votes: %0d host reads between two BIST pairs, bound 1", code, votes,
            host_turns_most));
      $display("wait: limit 0, pair, code %0d, %0d votes, worst %0d, bound %0d", code, votes,
               worst, bound);
      wait_clients_idle(8000);
    end
    cfg.preempt_limit    = PREEMPT_LIMIT_RESET;
    cfg.rd_wait          = RD_WAIT_RESET;
    u_stub.settle_cycles = settle_saved;
  endtask

  // A nominal code change between the two reads of a host pair: the second
  // strobe waits for the settle at the new code when the change is seen at
  // the capture of line 2k, else it is made at the old code. A change whose
  // edge ends the address phase leaves the first strobe at the old code, and
  // one on the edge that opens it moves the first strobe to the new code. An
  // untrimmed bank sees the new code on the write edge, a trimmed bank one
  // edge later.
  task automatic test_pair_code_change();
    maddr_t addr;
    ref_t   old_nominal;
    ref_t   prior_nominal;
    ref_t   new_nominal;
    int     w2;
    int     bound;
    $display("test: nominal code change between the reads of a host pair");
    old_nominal = cfg.nominal_ref;
    for (int trimmed = 0; trimmed < 2; trimmed++) begin
      foreach (CHANGE_AT[i]) begin
        prior_nominal = cfg.nominal_ref;
        new_nominal   = (i % 2 == 0) ? old_nominal - 8'd3 : old_nominal;
        addr          = line_addr(110, 2 * i);
        store_pair(addr, error_pattern(i % 3, i));
        host_wait_fast_ok(400);
        fork
          host_pair_read(addr, -1, pr);
          begin
            wait_cycles(CHANGE_AT[i]);
            code_pending <= 1'b1;
            if (!trimmed) cfg.nominal_ref <= new_nominal;
            @(posedge clk);
            code_pending    <= 1'b0;
            cfg.nominal_ref <= new_nominal;
          end
        join
        check_host_pair(addr, pr, 110, stored_pair(addr), $sformatf(
                        "code change in cycle %0d, trimmed %0d", CHANGE_AT[i], trimmed));
        if (CHANGE_AT[i] <= 1 && pr.strobe_at.size() != 0) begin
          check(pr.strobe_code[0] == (CHANGE_AT[i] == 1 ? prior_nominal : new_nominal), $sformatf(
                "first strobe at code %0d, code change in cycle %0d, trimmed %0d",
                pr.strobe_code[0],
                CHANGE_AT[i],
                trimmed
                ));
        end
        if (pr.strobe_at.size() == 2) begin
          w2    = pr.strobe_at[1] - pr.strobe_at[0] - pair_spacing();
          bound = settle_span() + 2;
          check(w2 <= bound, $sformatf("second strobe waited %0d cycles, bound %0d", w2, bound));
          if (w2 > 0) begin
            check(pr.strobe_code[1] == new_nominal,
                  "second strobe after a wait not at the new code");
          end
          $display(
              "wait: code change in cycle %0d, trimmed %0d, second strobe waited %0d, bound %0d",
              CHANGE_AT[i], trimmed, w2, bound);
        end
        // back to the nominal of the sequence for the next case
        host_wait_fast_ok(400);
      end
    end
    cfg.nominal_ref = old_nominal;
    wait_cycles(2);
    host_wait_fast_ok(400);
  endtask

  // An erase pulse is suspended once for both reads of a host pair.
  task automatic test_pair_erase_suspend();
    pe_status_e status;
    maddr_t     addr;
    $display("test: host pair in an erase suspend");
    cfg.erase_pulse      = 20'd3000;
    cfg.resume_min       = 20'd400;
    cfg.suspend_cycles   = 8'd16;
    cfg.erase_max_pulses = 8'd2;
    erase_total          = 0;
    erase_psect          = 23;
    erase_wrong_addr     = 0;
    addr                 = line_addr(24, 7);
    store_pair(addr, error_pattern(2, 4));
    fork
      pe_issue(ISSUER_USER, PE_ERASE, line_addr(23, 0), '0, 60000, status);
      begin
        wait (macro.erase_en);
        wait_cycles(300);
        host_pair_read(addr, -1, pr);
        check_host_pair(addr, pr, 24, stored_pair(addr), "host pair in an erase suspend");
        check(pr.strobe_at.size() == 2 && pr.strobe_at[1] - pr.strobe_at[0] == pair_spacing(),
              "second read of a pair in a suspend did not follow the first at once");
        check(
            pr.strobe_at.size() == 2 &&
              (pr.pulse_at < 0 || pr.pulse_at > pr.strobe_at[1] + read_span() - 1),
            $sformatf(
            "erase pulse resumed in cycle %0d, before the capture of line 2k + 1", pr.pulse_at));
        check(pr.issue <= int'(cfg.suspend_cycles) + 3, $sformatf(
              "host pair waited %0d cycles for the suspend, bound %0d",
              pr.issue,
              cfg.suspend_cycles + 3
              ));
        $display("wait: erase suspend, host pair %0d, bound %0d", pr.issue, cfg.suspend_cycles + 3);
      end
    join
    check(status == PE_OK, $sformatf("erase ended %s", status.name()));
    check(erase_total == cfg.erase_pulse, $sformatf(
          "erase enable %0d cycles, expected %0d", erase_total, cfg.erase_pulse));
    check(erase_wrong_addr == 0, "erase enable with a wrong sector address");
  endtask

  // The nominal code that the second read waits for never settles.
  task automatic test_pair_settle_timeout();
    maddr_t addr;
    ref_t   old_nominal;
    $display("test: settle time-out before the second read of a host pair");
    old_nominal        = cfg.nominal_ref;
    cfg.settle_timeout = 16'd300;
    u_stub.stuck_code  = int'(old_nominal) - 5;
    addr               = line_addr(112, 4);
    store_pair(addr, '0);
    host_wait_fast_ok(400);
    fork
      host_pair_read(addr, -1, pr);
      begin
        wait_cycles(2);
        code_pending <= 1'b1;
        @(posedge clk);
        code_pending    <= 1'b0;
        cfg.nominal_ref <= old_nominal - 8'd5;
      end
    join
    check(pr.req_error, "second read of a host pair did not end by settle time-out");
    check(pr.strobe_at.size() == 1 && pr.flag_at < 0 && pr.data_at < 0,
          "host pair ended by time-out showed a second strobe, flags or data");
    u_stub.stuck_code  = -1;
    cfg.nominal_ref    = old_nominal;
    cfg.settle_timeout = CFG_RESET.settle_timeout;
    wait_cycles(4);
    host_wait_fast_ok(2000);
    store_pair(addr, error_pattern(2, 9));
    host_pair_read(addr, -1, pr);
    check_host_pair(addr, pr, 112, stored_pair(addr), "host pair after the settle time-out");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cfg                  = CFG_RESET;
    cfg.settle_min       = 12'd8;
    cfg.erase_max_pulses = 8'd4;
    cfg.prog_max_pulses  = 8'd4;
    rst_n                = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;

    test_fast_path();
    test_back_to_back();
    test_votes();
    test_held_behind_client();
    test_starvation();
    test_preempt_zero();
    test_settle_rules();
    test_hv_timeout();
    test_erase_suspend();
    test_program_no_suspend();
    test_pe_issuers();
    test_hv_lost();
    test_nominal_change();
    test_nominal_write_edge();
    test_settle_blip();
    test_reset_and_ready();

    enter_mode(MODE_BCH);
    test_pair_host_timing();
    test_pair_client_votes();
    test_pair_host_in_client_pair();
    test_pair_preempt_zero();
    test_pair_code_change();
    test_pair_erase_suspend();
    test_pair_settle_timeout();

    wait_cycles(20);
    errors += u_stub.errors + u_bist.errors + u_test.errors + u_rec.errors + u_repair.errors;
    errors += owner_errors;
    if (errors == 0) begin
      $display("PASS cbr_bank_tb (%0d cycles, %0d strobes)", cycle, u_stub.strobes);
    end else begin
      $display("FAIL cbr_bank_tb (%0d errors)", errors);
    end
    $finish;
  end

endmodule
