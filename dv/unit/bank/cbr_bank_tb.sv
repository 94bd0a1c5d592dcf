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
  logic            swap_invalidate = 1'b0;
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
      .swap_invalidate(swap_invalidate),
      .macro          (macro),
      .host           (host),
      .rec_rd         (rec_rd),
      .repair_rd      (repair_rd),
      .bist_rd        (bist_rd),
      .test_rd        (test_rd),
      .rec_pe         (rec_pe),
      .repair_pe      (repair_pe),
      .user_pe        (user_pe)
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

  // idle command issuers
  initial begin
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

  // ---------------------------------------------------------------------------
  // Pin monitors
  // ---------------------------------------------------------------------------
  longint unsigned strobe_cycles          [$];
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

  always @(posedge clk) begin
    if (macro.rd_strobe) begin
      strobe_cycles.push_back(cycle);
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

    if (rst_n && (macro.prog_en || macro.erase_en) && !enable_q && !host.invalidate) begin
      missed_invalidates++;
    end
    enable_q <= rst_n && (macro.prog_en || macro.erase_en);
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
    bit    fast;
    int    wait_strobe;
    int    length;
    bit    single;
    bit    double_error;
    line_t data;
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

  task automatic pe_command(input pe_op_e op, input maddr_t addr, input line_t data,
                            output pe_status_e status);
    user_pe.cmd_valid <= 1'b1;
    user_pe.cmd_op    <= op;
    user_pe.cmd_addr  <= addr;
    user_pe.cmd_data  <= data;
    do @(posedge clk); while (!(user_pe.cmd_valid && user_pe.cmd_ready));
    user_pe.cmd_valid <= 1'b0;
    do @(posedge clk); while (!user_pe.done);
    status = user_pe.status;
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n <= 1'b0;
    addr_phase <= 1'b0;
    host.req_valid <= 1'b0;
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

    // host reads among client reads at nominal wait at most for one read
    first = u_bist.accepted;
    for (int i = 0; i < 60; i++) begin
      client_read("bist", line_addr(61, i), cfg.nominal_ref, VOTE_1);
    end
    wait (u_bist.accepted > first + 2);
    for (int i = 0; i < 5; i++) begin
      host_read_check(line_addr(62, i), 1'b0, r);
      check(r.wait_strobe <= int'(cfg.rd_wait) + 1, $sformatf(
            "held host read waited %0d cycles behind one read", r.wait_strobe));
      wait_cycles(i);
    end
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
    bound = int'(cfg.rd_wait) + 1 + u_stub.settle_cycles + 8;
    check(r.wait_strobe <= int'(bound), $sformatf(
          "held host read waited %0d cycles, bound %0d", r.wait_strobe, bound));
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
    bound = 2 * (u_stub.settle_cycles + 8) + int'(cfg.rd_wait) + 2;
    check(worst_wait <= int'(bound), $sformatf(
          "host waited %0d cycles, bound %0d", worst_wait, bound));
    wait_clients_idle(4000);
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
      pe_command(PE_ERASE, line_addr(20, 0), '0, status);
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
      pe_command(PE_ERASE, line_addr(21, 0), '0, status);
      begin
        wait (macro.erase_en);
        wait_cycles(500);
        host_read_check(line_addr(22, 1), 1'b0, r);
        check(r.wait_strobe >= int'(cfg.suspend_cycles), "host read inside the suspend wait");
        check(r.wait_strobe <= int'(cfg.suspend_cycles) + 4, $sformatf(
              "suspend took %0d cycles", r.wait_strobe));
        wait (macro.erase_en);
        wait_cycles(2);
        host_read_check(line_addr(22, 2), 1'b0, r);
        check(r.wait_strobe >= int'(cfg.resume_min), "resumed pulse suspended before resume_min");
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
      pe_command(PE_PROG, line_addr(21, 3), data, status);
      begin
        wait (macro.prog_en);
        wait_cycles(10);
        host_read_check(line_addr(22, 5), 1'b0, r);
        check(r.wait_strobe >= 190, "host read went in during a program pulse");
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
    test_settle_rules();
    test_hv_timeout();
    test_erase_suspend();
    test_program_no_suspend();
    test_reset_and_ready();

    wait_cycles(20);
    errors += u_stub.errors + u_bist.errors + u_test.errors + u_rec.errors + u_repair.errors;
    if (errors == 0) begin
      $display("PASS cbr_bank_tb (%0d cycles, %0d strobes)", cycle, u_stub.strobes);
    end else begin
      $display("FAIL cbr_bank_tb (%0d errors)", errors);
    end
    $finish;
  end

endmodule
