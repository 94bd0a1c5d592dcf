// =============================================================================
// cbr_repair_tb.sv : repair engine unit testbench on one real bank
// =============================================================================

module cbr_repair_tb;
  import cbr_pkg::*;
  import cbr_flash_dpi_pkg::*;
  import cbr_ref_pkg::*;
  import cbr_ref_bch_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench settings
  // ---------------------------------------------------------------------------
  localparam realtime CLK_HALF = 1.1765ns;
  localparam int FAST_RD_WAIT = 3;
  localparam int ERASE_PULSE = 512;
  localparam int OTHER_STUCK_LINE = 300;
  localparam int BOOT_LIMIT = 200_000;
  localparam int REPAIR_LIMIT = 2_000_000;
  localparam int READ_LIMIT = 2_000;
  localparam int LOG_LINES = LOG_SLOTS * RECORD_COPIES;
  localparam int NONE = -1;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  int errors = 0;
  int checks = 0;

  initial begin
    #(2.353ns * 40_000_000);
    $display("FAIL cbr_repair_tb watchdog");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  cbr_repair_if cmd ();

  cbr_macro_if macro ();
  cbr_host_if host ();
  cbr_bank_if rec_rd ();
  cbr_bank_if repair_rd_0 ();
  cbr_bank_if repair_rd_1 ();
  cbr_bank_if bist_rd ();
  cbr_bank_if test_rd ();
  cbr_pe_if rec_pe ();
  cbr_pe_if repair_pe_0 ();
  cbr_pe_if repair_pe_1 ();
  cbr_pe_if user_pe ();
  cbr_rec_if rec_regs ();
  cbr_rec_if rec_repair_0 ();
  cbr_rec_if rec_repair_1 ();
  cbr_cam_upd_if cam_upd_0 ();
  cbr_cam_upd_if cam_upd_1 ();
  cbr_cam_if lk_ahb_addr ();
  cbr_cam_if lk_ahb_held ();
  cbr_cam_if lk_regs_0 ();
  cbr_cam_if lk_regs_1 ();
  cbr_cam_if lk_bist ();

  logic [CAM_ENTRIES-1:0]              cam_act_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] cam_act_lsect;

  // ---------------------------------------------------------------------------
  // Engine, bank 0, its record store and the CAM
  // ---------------------------------------------------------------------------
  // nominal codes of the banks as the trim unit gives them, forced in one case
  bit                                  nominal_override = 1'b0;
  ref_t [  NUM_BANKS-1:0]              nominal_forced;
  ref_t [  NUM_BANKS-1:0]              repair_nominal;

  assign repair_nominal = nominal_override ? nominal_forced : {cfg.nominal_ref, cfg.nominal_ref};

  logic [NUM_BANKS-1:0] repair_hold;

  cbr_disturb_if disturb_0 ();
  cbr_disturb_if disturb_1 ();

  assign disturb_1.cleared = 1'b1;
  assign disturb_1.events_settled = 1'b1;

  logic               erase_ok;
  logic [PSECT_W-1:0] erase_psect;

  cbr_repair u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .bank_nominal(repair_nominal),
      .bank_mode({MODE_BCH, MODE_SECDED}),
      .bank_hold(repair_hold),
      .cmd(cmd),
      .rd_0(repair_rd_0),
      .rd_1(repair_rd_1),
      .pe_0(repair_pe_0),
      .pe_1(repair_pe_1),
      .rec_0(rec_repair_0),
      .rec_1(rec_repair_1),
      .dist_0(disturb_0),
      .dist_1(disturb_1)
  );

  cbr_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .ready          (rec_regs.ready),
      .code_pending   (1'b0),
      .swap_invalidate(cam_upd_0.swapped),
      .rec_hold       (rec_regs.busy & rec_regs.ready),
      .repair_hold    (repair_hold[0]),
      .mode           (MODE_SECDED),
      .macro          (macro),
      .host           (host),
      .rec_rd         (rec_rd),
      .repair_rd      (repair_rd_0),
      .bist_rd        (bist_rd),
      .test_rd        (test_rd),
      .rec_pe         (rec_pe),
      .repair_pe      (repair_pe_0),
      .user_pe        (user_pe),
      .erase_ok       (erase_ok),
      .erase_psect    (erase_psect)
  );

  // counters and refresh queue of bank 0, as the issuer sees them
  cbr_disturb #(
      .BANK_ID(0)
  ) u_disturb (
      .clk        (clk),
      .rst_n      (rst_n),
      .macro      (macro),
      .erase_ok   (erase_ok),
      .erase_psect(erase_psect),
      .counters   (disturb_0)
  );

  // no trim table: the boot load goes ahead at once
  cbr_trim_if trim_0 ();

  assign trim_0.boot_go   = 1'b1;
  assign trim_0.use_valid = 1'b0;
  assign trim_0.use_table = '0;

  cbr_record_store #(
      .BANK_ID(0)
  ) u_record_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rd        (rec_rd),
      .pe        (rec_pe),
      .cam       (cam_upd_0),
      .rec_regs  (rec_regs),
      .disturb   (disturb_0),
      .rec_repair(rec_repair_0),
      .trim      (trim_0)
  );

  cbr_remap_cam u_remap_cam (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_ahb_addr(lk_ahb_addr),
      .lk_ahb_held(lk_ahb_held),
      .lk_regs_0  (lk_regs_0),
      .lk_regs_1  (lk_regs_1),
      .lk_bist    (lk_bist),
      .upd_0      (cam_upd_0),
      .upd_1      (cam_upd_1),
      .act_valid  (cam_act_valid),
      .act_lsect  (cam_act_lsect)
  );

  // ---------------------------------------------------------------------------
  // Flash model on bank 0, bank 1 pins quiet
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

  assign fm_rd_strobe[0]           = macro.rd_strobe;
  assign fm_addr[0]                = macro.addr;
  assign macro.rdata               = fm_rdata[0];
  assign fm_ref_code[0]            = macro.ref_code;
  assign macro.settle_done         = fm_settle_done[0];
  assign fm_hv_req[0]              = macro.hv_req;
  assign fm_hv_mode[0]             = macro.hv_mode;
  assign macro.hv_ready            = fm_hv_ready[0];
  assign fm_prog_en[0]             = macro.prog_en;
  assign fm_prog_mask[0]           = macro.prog_mask;
  assign fm_erase_en[0]            = macro.erase_en;

  assign fm_rd_strobe[1]           = 1'b0;
  assign fm_addr[1]                = '0;
  assign fm_ref_code[1]            = NOMINAL_REF_RESET;
  assign fm_hv_req[1]              = 1'b0;
  assign fm_hv_mode[1]             = 1'b0;
  assign fm_prog_en[1]             = 1'b0;
  assign fm_prog_mask[1]           = '0;
  assign fm_erase_en[1]            = 1'b0;

  // ---------------------------------------------------------------------------
  // Bank 1 in BCH mode: pair reads, pair programs and records, not ready
  // until a BCH case opens it
  // ---------------------------------------------------------------------------
  cbr_pair_bank_stub u_pair_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (repair_rd_1),
      .pe   (repair_pe_1),
      .rec  (rec_repair_1)
  );

  assign cam_upd_1.sh_we           = 1'b0;
  assign cam_upd_1.sh_spare        = '0;
  assign cam_upd_1.sh_valid        = 1'b0;
  assign cam_upd_1.sh_lsect        = '0;
  assign cam_upd_1.swap            = 1'b0;

  // ---------------------------------------------------------------------------
  // Other clients, idle
  // ---------------------------------------------------------------------------
  assign bist_rd.req_valid         = 1'b0;
  assign bist_rd.req_op            = OP_READ;
  assign bist_rd.req_addr          = '0;
  assign bist_rd.req_ref           = '0;
  assign bist_rd.req_votes         = VOTE_1;
  assign bist_rd.req_mask          = '0;

  assign user_pe.cmd_valid         = 1'b0;
  assign user_pe.cmd_op            = PE_PROG;
  assign user_pe.cmd_addr          = '0;
  assign user_pe.cmd_data          = '0;
  assign user_pe.cmd_lsect_valid   = 1'b0;
  assign user_pe.cmd_lsect         = '0;

  assign rec_regs.cmd_valid        = 1'b0;
  assign rec_regs.cmd_table        = '0;

  assign host.fast_strobe          = 1'b0;
  assign host.fast_addr            = '0;

  assign lk_ahb_addr.bank          = '0;
  assign lk_ahb_addr.lsect         = '0;
  assign lk_ahb_held.bank          = '0;
  assign lk_ahb_held.lsect         = '0;
  assign lk_regs_1.bank            = '0;
  assign lk_regs_1.lsect           = '0;
  assign lk_bist.bank              = '0;
  assign lk_bist.lsect             = '0;

  // ---------------------------------------------------------------------------
  // Bench-driven ports
  // ---------------------------------------------------------------------------
  initial begin
    cmd.cmd_valid     = 1'b0;
    cmd.cmd_bank      = '0;
    cmd.cmd_lsect     = '0;
    cmd.cmd_mode      = REPAIR_COPY;
    cmd.cmd_line      = '0;
    cmd.cmd_data      = '0;
    cmd.cmd_data_hi   = '0;
    cmd.cmd_queued    = 1'b0;
    cmd.cmd_psect     = '0;
    cmd.cand_valid    = '0;
    cmd.cand_lsect    = '0;
    test_rd.req_valid = 1'b0;
    test_rd.req_op    = OP_READ;
    test_rd.req_addr  = '0;
    test_rd.req_ref   = NOMINAL_REF_RESET;
    test_rd.req_votes = VOTE_1;
    test_rd.req_mask  = '0;
    host.req_valid    = 1'b0;
    host.req_addr     = '0;
    lk_regs_0.bank    = '0;
    lk_regs_0.lsect   = '0;
    disturb_0.threshold  = '0;
    disturb_0.read_req   = 1'b0;
    disturb_0.read_psect = '0;
    disturb_0.take       = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Checks and monitors
  // ---------------------------------------------------------------------------
  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("[%0t] ERROR %s", $time, message);
    end
  endtask

  int prog_accepts = 0;
  int erase_accepts = 0;
  int record_line = NONE;

  // last spare a refresh of bank 0 took, as the bench sees it
  int model_last = SPARES - 1;
  bit watch_bank1 = 1'b1;

  always @(posedge clk) begin
    if (rst_n && repair_pe_0.cmd_valid && repair_pe_0.cmd_ready) begin
      if (repair_pe_0.cmd_op == PE_PROG) prog_accepts++;
      else erase_accepts++;
    end
    if (rst_n && rec_pe.cmd_valid && rec_pe.cmd_ready) record_line = int'(rec_pe.cmd_addr.line);
    if (rst_n && watch_bank1 && (repair_rd_1.req_valid || repair_pe_1.cmd_valid ||
                                 rec_repair_1.cmd_valid)) begin
      errors++;
      watch_bank1 = 1'b0;
      $display("[%0t] ERROR request on the bank 1 ports", $time);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model and bench state
  // ---------------------------------------------------------------------------
  cbr_ref_model ref_model;
  int unsigned  seed;

  line_t        source_data  [LINES];
  bit           source_double[LINES];

  typedef struct {
    repair_status_e status;
    int             spare;
    int             retired;
    bit             record;
    int             fail_line;
    spare_table_t   table_;
  } expect_t;

  typedef struct {
    spare_table_t start;
    int           lsect;
    repair_mode_e mode;
    int           patch_line;
    bit           weak_erase[SPARES];
    int           weak_line[SPARES];
    int           double_line;
  } plan_t;

  function automatic line_t random_line();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic spare_entry_t entry(input spare_state_e state, input int lsect);
    return '{state: state, lsect: LSECT_W'(lsect)};
  endfunction

  function automatic void table_to_entries(input spare_table_t table_in,
                                           output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = table_in[spare];
  endfunction

  function automatic spare_table_t model_table();
    spare_table_t result;
    for (int spare = 0; spare < SPARES; spare++) begin
      result[spare] = spare_entry_t'(ref_model.spare_table[0][spare]);
    end
    return result;
  endfunction

  function automatic plan_t new_plan(input spare_table_t start, input int lsect,
                                     input repair_mode_e mode);
    plan_t plan;
    plan.start       = start;
    plan.lsect       = lsect;
    plan.mode        = mode;
    plan.patch_line  = NONE;
    plan.double_line = NONE;
    for (int spare = 0; spare < SPARES; spare++) begin
      plan.weak_erase[spare] = 1'b0;
      plan.weak_line[spare]  = NONE;
    end
    return plan;
  endfunction

  // Outcome of a repair, worked out from the plan alone
  function automatic expect_t predict(input plan_t plan);
    expect_t      result;
    spare_table_t work;
    int           spare;
    int           weak_at;
    work             = plan.start;
    result.retired   = 0;
    result.record    = 1'b0;
    result.fail_line = 0;
    result.spare     = NONE;
    result.table_    = plan.start;
    forever begin
      spare = NONE;
      for (int index = SPARES - 1; index >= 0; index--) begin
        if (work[index].state == SPARE_FREE) spare = index;
      end
      if (spare == NONE) begin
        result.status = REPAIR_NO_SPARE;
        result.record = result.retired != 0;
        if (result.record) result.table_ = work;
        return result;
      end
      if (plan.weak_erase[spare]) begin
        work[spare].state = SPARE_RETIRED;
        result.retired++;
        continue;
      end
      if (plan.mode != REPAIR_NO_COPY) begin
        weak_at = plan.weak_line[spare];
        if (weak_at != NONE && (plan.double_line == NONE || weak_at < plan.double_line)) begin
          work[spare].state = SPARE_RETIRED;
          result.retired++;
          continue;
        end
        if (plan.double_line != NONE) begin
          result.status    = REPAIR_UNCORRECTABLE;
          result.fail_line = plan.double_line;
          return result;
        end
      end
      for (int index = 0; index < SPARES; index++) begin
        if (work[index].state == SPARE_MAPPED && int'(work[index].lsect) == plan.lsect) begin
          work[index].state = SPARE_RETIRED;
        end
      end
      work[spare]   = entry(SPARE_MAPPED, plan.lsect);
      result.status = REPAIR_OK;
      result.spare  = spare;
      result.record = 1'b1;
      result.table_ = work;
      return result;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Array setup
  // ---------------------------------------------------------------------------
  // Lines are programmed with the given density, the rest stay erased. Every
  // tenth written line carries one flipped cell for the decoder to correct.
  task automatic fill_sector(input int psect, input int percent);
    codeword_t code;
    for (int line = 0; line < LINES; line++) begin
      source_double[line] = 1'b0;
      if ($urandom_range(0, 99) < percent) begin
        source_data[line] = random_line();
        code = ref_model.encode(source_data[line]);
        if (line % 10 == 3) code[$urandom_range(0, CODE_W-1)] ^= 1'b1;
        u_flash.preload_line(0, psect, line, code);
      end else begin
        source_data[line] = '1;
      end
    end
  endtask

  task automatic force_line(input int psect, input int line);
    source_data[line] = random_line();
    u_flash.preload_line(0, psect, line, ref_model.encode(source_data[line]));
  endtask

  task automatic make_double(input int psect, input int line);
    codeword_t code;
    int        first;
    int        second;
    source_data[line] = random_line();
    first = $urandom_range(0, CODE_W - 1);
    second = (first + 1 + $urandom_range(0, CODE_W - 2)) % CODE_W;
    code = ref_model.encode(source_data[line]);
    code[first] ^= 1'b1;
    code[second] ^= 1'b1;
    source_double[line] = 1'b1;
    u_flash.preload_line(0, psect, line, code);
  endtask

  // A spare cell stuck high fails every erase verify.
  task automatic weak_erase_spare(input int spare);
    u_flash.stick_cell(0, int'(spare_psect(SPARE_W'(spare))), 5, 3, 150.0);
  endtask

  // A stuck erased cell where the copied line needs a 0 exhausts the program.
  task automatic weak_program_spare(input int spare, input int line);
    codeword_t code;
    int        cell_index;
    code = ref_model.encode(source_data[line]);
    cell_index = NONE;
    for (int index = CODE_W - 1; index >= 0; index--) if (!code[index]) cell_index = index;
    u_flash.stick_cell(0, int'(spare_psect(SPARE_W'(spare))), line, cell_index, 80.0);
  endtask

  // the same for any sector, where a main sector must take a copy
  task automatic weak_program_psect(input int psect, input int line);
    codeword_t code;
    int        cell_index;
    code = ref_model.encode(source_data[line]);
    cell_index = NONE;
    for (int index = CODE_W - 1; index >= 0; index--) if (!code[index]) cell_index = index;
    u_flash.stick_cell(0, psect, line, cell_index, 80.0);
  endtask

  task automatic write_log(input int slot, input int sequence_number, input spare_table_t table_in);
    logic [9:0] entries[SPARES];
    table_to_entries(table_in, entries);
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      u_flash.preload_line(0, PSECT_INFO_BASE, LOG_SLOTS * copy + slot, ref_model.record_codeword(
                           sequence_number, entries));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and boot
  // ---------------------------------------------------------------------------
  task automatic fresh_array();
    u_flash.init(seed);
    ref_model     = new(seed);
    prog_accepts  = 0;
    erase_accepts = 0;
  endtask

  task automatic reset_pulse(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic boot(input string name);
    int waited;
    reset_pulse(4);
    waited = 0;
    while (!rec_regs.ready && waited < BOOT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(rec_regs.ready, $sformatf("%s: bank ready after the boot", name));
    ref_model.boot_load(0);
    model_last = SPARES - 1;
  endtask

  // ---------------------------------------------------------------------------
  // Port tasks
  // ---------------------------------------------------------------------------
  task automatic test_read(input int psect, input int line, output line_t data,
                           output bit double_error, output bit ok);
    int waited;
    @(negedge clk);
    test_rd.req_valid = 1'b1;
    test_rd.req_addr  = '{psect: PSECT_W'(psect), line: LINE_W'(line)};
    test_rd.req_ref   = cfg.nominal_ref;
    #1ps;
    waited = 0;
    while (!test_rd.req_ready && waited < READ_LIMIT) begin
      @(negedge clk);
      #1ps;
      waited++;
    end
    @(negedge clk);
    test_rd.req_valid = 1'b0;
    while (!test_rd.rsp_valid && waited < READ_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    ok           = test_rd.rsp_valid && test_rd.rsp_status == RSP_OK;
    data         = test_rd.rsp_data;
    double_error = test_rd.rsp_double;
  endtask

  task automatic lookup(input int lsect, output int psect);
    @(negedge clk);
    lk_regs_0.bank  = '0;
    lk_regs_0.lsect = LSECT_W'(lsect);
    #1ps;
    psect = int'(lk_regs_0.psect);
  endtask

  task automatic issue(input int bank, input int lsect, input repair_mode_e mode,
                       input int patch_line, input line_t patch_data,
                       input line_t patch_data_hi = '0);
    @(negedge clk);
    cmd.cmd_valid   = 1'b1;
    cmd.cmd_bank    = BANK_W'(bank);
    cmd.cmd_lsect   = LSECT_W'(lsect);
    cmd.cmd_mode    = mode;
    cmd.cmd_line    = LINE_W'(patch_line < 0 ? 0 : patch_line);
    cmd.cmd_data    = patch_data;
    cmd.cmd_data_hi = patch_data_hi;
    #1ps;
    while (!cmd.cmd_ready) begin
      @(negedge clk);
      #1ps;
    end
    @(negedge clk);
    cmd.cmd_valid = 1'b0;
  endtask

  // Waits for done, checking busy and the hold of the sector on the way.
  task automatic wait_done(input string name, input int bank, input int lsect, output bit finished,
                           input bit ends_at_once = 1'b0);
    int waited;
    bit hold_bad;
    waited   = 0;
    hold_bad = 1'b0;
    if (ends_at_once) begin
      check(cmd.done && !cmd.busy && cmd.hold == '0, $sformatf(
            "%s: done at once without busy or hold", name));
    end
    while (!cmd.done && waited < REPAIR_LIMIT) begin
      if (!cmd.busy || !cmd.hold[bank] || cmd.hold[1-bank] || int'(cmd.hold_lsect) != lsect) begin
        hold_bad = 1'b1;
      end
      @(negedge clk);
      waited++;
    end
    finished = cmd.done;
    check(finished, $sformatf("%s: done within %0d cycles", name, REPAIR_LIMIT));
    check(!hold_bad, $sformatf("%s: busy and hold high from accept to done", name));
    @(negedge clk);
    check(!cmd.done && !cmd.busy && cmd.hold == '0, $sformatf("%s: done one cycle", name));
  endtask

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  task automatic check_outcome(input string name, input expect_t expected,
                               input spare_table_t table_before, input int seq_before);
    check(cmd.status == expected.status, $sformatf(
          "%s: status %s, expected %s", name, cmd.status.name(), expected.status.name()));
    check(int'(cmd.retired) == expected.retired, $sformatf(
          "%s: retired %0d, expected %0d", name, cmd.retired, expected.retired));
    if (expected.status == REPAIR_OK) begin
      check(int'(cmd.spare) == expected.spare, $sformatf(
            "%s: spare %0d, expected %0d", name, cmd.spare, expected.spare));
    end
    if (expected.status == REPAIR_UNCORRECTABLE) begin
      check(int'(cmd.fail_line) == expected.fail_line, $sformatf(
            "%s: fail line %0d, expected %0d", name, cmd.fail_line, expected.fail_line));
    end
    if (expected.record) begin
      check(rec_regs.table_ == expected.table_, $sformatf("%s: spare table after the record", name
            ));
      check(int'(rec_regs.seq) == seq_before + 1, $sformatf("%s: one record written", name));
    end else begin
      check(rec_regs.table_ == table_before, $sformatf("%s: spare table unchanged", name));
      check(int'(rec_regs.seq) == seq_before, $sformatf("%s: no record written", name));
    end
  endtask

  // Mapping of every spare's sector in the CAM equals the table.
  task automatic check_cam(input string name, input spare_table_t table_in, input int lsect);
    int psect;
    int expected;
    expected = lsect;
    for (int spare = 0; spare < SPARES; spare++) begin
      if ((table_in[spare].state == SPARE_MAPPED || table_in[spare].state == SPARE_HOME) &&
          int'(table_in[spare].lsect) == lsect) begin
        expected = int'(spare_psect(SPARE_W'(spare)));
      end
    end
    lookup(lsect, psect);
    check(psect == expected, $sformatf(
          "%s: CAM maps sector %0d to %0d, expected %0d", name, lsect, psect, expected));
  endtask

  // Every line read back through the bank at the mapped sector.
  task automatic check_data(input string name, input int lsect, input int patch_line,
                            input line_t patch_data);
    int    psect;
    line_t data;
    line_t want;
    bit    double_error;
    bit    ok;
    int    wrong;
    lookup(lsect, psect);
    wrong = 0;
    for (int line = 0; line < LINES; line++) begin
      want = (line == patch_line) ? patch_data : source_data[line];
      test_read(psect, line, data, double_error, ok);
      if (!ok || double_error || data !== want) begin
        if (wrong == 0) begin
          $display("%s: line %0d of sector %0d reads %h, expected %h", name, line, psect, data,
                   want);
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: %0d lines differ from the source", name, wrong));
  endtask

  // ---------------------------------------------------------------------------
  // One repair from setup to checks
  // ---------------------------------------------------------------------------
  task automatic run_repair_live(input string name, input plan_t plan, input line_t patch_data,
                                 input bit check_lines, output expect_t expected,
                                 output bit finished);
    spare_table_t table_before;
    int           seq_before;
    expected     = predict(plan);
    table_before = rec_regs.table_;
    seq_before   = int'(rec_regs.seq);
    check(table_before == plan.start, $sformatf("%s: booted table equals the plan", name));
    issue(0, plan.lsect, plan.mode, plan.patch_line, patch_data);
    wait_done(name, 0, plan.lsect, finished);
    if (!finished) return;
    check_outcome(name, expected, table_before, seq_before);
    check_cam(name, expected.table_, plan.lsect);
    if (check_lines && expected.status == REPAIR_OK) begin
      check_data(name, plan.lsect, plan.patch_line, patch_data);
    end

    $display("%s: %s, spare %0d, retired %0d", name, cmd.status.name(), cmd.spare, cmd.retired);
  endtask

  task automatic run_repair(input string name, input plan_t plan, input line_t patch_data,
                            input bit check_lines);
    expect_t expected;
    bit      finished;
    run_repair_live(name, plan, patch_data, check_lines, expected, finished);
    if (!finished) return;

    // the mapping survives a reboot
    boot({name, " reboot"});
    check(rec_regs.table_ == expected.table_, $sformatf("%s: table after the reboot", name));
    check(model_table() == expected.table_, $sformatf("%s: model boot gives the table", name));
    check_cam({name, " reboot"}, expected.table_, plan.lsect);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_plain_copy();
    plan_t plan;
    fresh_array();
    fill_sector(7, 100);
    boot("plain");
    plan = new_plan('0, 7, REPAIR_COPY);
    run_repair("plain copy", plan, '0, 1'b1);
  endtask

  // The nominal codes move once the copy has started, and bank 1 has another
  // code. The source reads keep the code of bank 0 taken at the copy start.
  task automatic case_nominal_moving();
    plan_t plan;
    fresh_array();
    fill_sector(9, 100);
    boot("nominal moving");
    plan             = new_plan('0, 9, REPAIR_COPY);
    nominal_override = 1'b1;
    nominal_forced   = {ref_t'(cfg.nominal_ref + 25), cfg.nominal_ref};
    fork
      run_repair("nominal moving", plan, '0, 1'b1);
      begin
        wait (u_dut.run_q);
        @(negedge clk);
        nominal_forced = {cfg.nominal_ref, ref_t'(cfg.nominal_ref + 40)};
      end
    join
    nominal_override = 1'b0;
  endtask

  // the last line needs no program, so the copy ends from the read stage
  task automatic case_last_line_erased();
    plan_t   plan;
    expect_t expected;
    bit      finished;
    fresh_array();
    fill_sector(9, 100);
    source_data[LINES-1] = '1;
    u_flash.preload_line(0, 9, LINES - 1, '1);
    boot("last line erased");
    plan = new_plan('0, 9, REPAIR_COPY);
    run_repair_live("last line erased", plan, '0, 1'b1, expected, finished);

    // The second relocation follows without a reset, because a reboot would
    // also clear a copy stage left running by the first.
    fill_sector(10, 100);
    plan = new_plan(expected.table_, 10, REPAIR_COPY);
    run_repair("copy after a last erased line", plan, '0, 1'b1);
  endtask

  task automatic case_no_copy();
    plan_t plan;
    fresh_array();
    fill_sector(9, 30);
    make_double(9, 0);
    boot("no copy");
    plan = new_plan('0, 9, REPAIR_NO_COPY);
    for (int line = 0; line < LINES; line++) source_data[line] = '1;
    run_repair("no copy", plan, '0, 1'b1);
    check(prog_accepts == 0, "no copy: no program command");
  endtask

  task automatic case_patch();
    plan_t plan;
    line_t patch_data;
    fresh_array();
    fill_sector(12, 6);
    make_double(12, 40);
    boot("patch");
    patch_data = random_line();
    plan = new_plan('0, 12, REPAIR_PATCH);
    plan.patch_line = 40;
    run_repair("patch", plan, patch_data, 1'b1);
  endtask

  task automatic case_weak_erase();
    plan_t        plan;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[0] = entry(SPARE_MAPPED, 100);
    write_log(0, 1, start);
    fill_sector(20, 6);
    weak_erase_spare(1);
    boot("weak erase");
    plan = new_plan(start, 20, REPAIR_COPY);
    plan.weak_erase[1] = 1'b1;
    run_repair("weak erase spare", plan, '0, 1'b1);
  endtask

  task automatic case_weak_program();
    plan_t plan;
    fresh_array();
    fill_sector(21, 6);
    force_line(21, 200);
    weak_program_spare(0, 200);
    boot("weak program");
    plan = new_plan('0, 21, REPAIR_COPY);
    plan.weak_line[0] = 200;
    run_repair("weak program spare", plan, '0, 1'b1);
  endtask

  task automatic case_no_spare();
    plan_t        plan;
    spare_table_t start;
    fresh_array();
    for (int spare = 0; spare < 4; spare++) start[spare] = entry(SPARE_RETIRED, 0);
    for (int spare = 4; spare < SPARES; spare++) start[spare] = entry(SPARE_MAPPED, 26 + spare);
    write_log(0, 3, start);
    fill_sector(30, 6);
    boot("no spare");
    plan = new_plan(start, 30, REPAIR_COPY);
    run_repair("no spare", plan, '0, 1'b0);
    check(erase_accepts == 0, "no spare: no erase");
  endtask

  task automatic case_last_spare_weak();
    plan_t        plan;
    spare_table_t start;
    fresh_array();
    for (int spare = 0; spare < SPARES - 1; spare++) start[spare] = entry(SPARE_MAPPED, 60 + spare);
    start[SPARES-1] = entry(SPARE_FREE, 0);
    write_log(0, 5, start);
    fill_sector(31, 6);
    weak_erase_spare(SPARES - 1);
    boot("last spare weak");
    plan = new_plan(start, 31, REPAIR_COPY);
    plan.weak_erase[SPARES-1] = 1'b1;
    run_repair("last spare weak", plan, '0, 1'b0);
  endtask

  task automatic case_double();
    plan_t plan;
    fresh_array();
    fill_sector(40, 6);
    make_double(40, 300);
    boot("double");
    plan = new_plan('0, 40, REPAIR_COPY);
    plan.double_line = 300;
    run_repair("double error", plan, '0, 1'b0);
  endtask

  task automatic case_rerepair();
    plan_t        plan;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[0] = entry(SPARE_MAPPED, 50);
    start[2] = entry(SPARE_MAPPED, 51);
    write_log(0, 7, start);
    fill_sector(50, 20);
    fill_sector(int'(spare_psect(0)), 20);
    boot("re-repair");
    plan = new_plan(start, 50, REPAIR_COPY);
    run_repair("re-repair", plan, '0, 1'b1);
  endtask

  task automatic case_refused();
    spare_table_t start;
    bit           finished;
    fresh_array();
    start = '0;
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      start[0] = entry(SPARE_MAPPED, slot);
      write_log(slot, slot + 1, start);
    end
    u_flash.stick_cell(0, PSECT_INFO_BASE + 1, OTHER_STUCK_LINE, 5, 200.0);
    reset_pulse(4);

    // while the bank boots
    issue(0, 70, REPAIR_COPY, NONE, '0);
    wait_done("refused during boot", 0, 70, finished);
    check(cmd.status == REPAIR_REFUSED, "refused during boot: status");
    while (!rec_regs.ready) @(negedge clk);
    ref_model.boot_load(0);
    check(rec_regs.table_ == start, "full log: booted table");

    // bank 1 never becomes ready here
    issue(1, 70, REPAIR_COPY, NONE, '0);
    wait_done("refused bank 1", 1, 70, finished);
    check(cmd.status == REPAIR_REFUSED, "refused bank 1: status");

    // The compaction of the full log fails its erase on the stuck cell of
    // sector 265, which ends the record write with an error.
    issue(0, 70, REPAIR_NO_COPY, NONE, '0);
    wait_done("log full", 0, 70, finished);
    check(cmd.status == REPAIR_RECORD_ERROR, "log full: status");
    check(rec_regs.rec_error, "log full: record error set");
    check(rec_regs.table_ == start, "log full: table unchanged");
    check_cam("log full", start, 70);

    issue(0, 71, REPAIR_COPY, NONE, '0);
    wait_done("refused after a record error", 0, 71, finished);
    check(cmd.status == REPAIR_REFUSED, "refused after a record error: status");
    check(erase_accepts == 1, "refusals start no erase");
  endtask

  // A reset in the copy leaves no record, and the repair then runs again.
  task automatic case_reset_copy();
    plan_t plan;
    int    waited;
    fresh_array();
    fill_sector(80, 25);
    boot("reset in copy");
    prog_accepts = 0;
    issue(0, 80, REPAIR_COPY, NONE, '0);
    waited = 0;
    while (prog_accepts < 20 && waited < REPAIR_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(cmd.busy, "reset in copy: copy running");
    boot("reset in copy");
    check(rec_regs.table_ == '0, "reset in copy: old mapping");
    check(model_table() == '0, "reset in copy: model boot gives the old mapping");
    check_cam("reset in copy", '0, 80);
    plan = new_plan('0, 80, REPAIR_COPY);
    run_repair("repair after a reset in copy", plan, '0, 1'b1);
  endtask

  // A reset while copy c of the record is pulsed resolves to the mapping that
  // the boot vote of the cells gives, and the same on the boot after.
  task automatic case_reset_record(input int copy_index, input bit power_cut);
    string        name;
    spare_table_t old_table;
    spare_table_t new_table;
    spare_table_t first_table;
    int           waited;
    name = $sformatf("reset in record copy %0d%s", copy_index, power_cut ? " with power loss" : "");
    fresh_array();
    boot(name);
    old_table    = '0;
    new_table    = '0;
    new_table[0] = entry(SPARE_MAPPED, 90);
    record_line  = NONE;
    issue(0, 90, REPAIR_NO_COPY, NONE, '0);
    waited = 0;
    while (record_line != LOG_SLOTS * copy_index && waited < REPAIR_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    while (!fm_prog_en[0] && waited < REPAIR_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    check(cmd.busy && fm_prog_en[0], {name, ": cut during a record pulse"});
    if (power_cut) u_flash.power_loss();
    boot(name);
    first_table = rec_regs.table_;
    check(first_table == old_table || first_table == new_table, {name, ": old or new mapping"});
    if (copy_index == 0) check(first_table == old_table, {name, ": old mapping"});
    check(model_table() == first_table, {name, ": model boot agrees"});
    check_cam(name, first_table, 90);
    boot({name, " second boot"});
    check(rec_regs.table_ == first_table, {name, ": same mapping on the next boot"});
    $display("%s: %s mapping", name, first_table == new_table ? "new" : "old");
  endtask

  // ---------------------------------------------------------------------------
  // Refresh model
  // ---------------------------------------------------------------------------
  // Every spare of bank 0 that the engine may write, its faults, and the
  // faults of the main sector and the source, as a refresh plan.
  typedef struct {
    spare_table_t start;
    bit           queued;
    int           psect;
    int           lsect;
    bit           cand_valid;
    int           cand_lsect;
    bit           weak_erase[SPARES];
    int           weak_line[SPARES];
    int           readback_line[SPARES];
    bit           main_weak_erase;
    int           main_readback_line;
    int           main_weak_line;
    int           back_double_line;
    bit           back_timeout;
    int           double_line;
    int           reread_line;
    bit           record_fails;
  } rplan_t;

  typedef struct {
    repair_status_e status;
    int             lsect;
    int             result_lsect;
    int             result_source;
    int             spare;
    int             retired;
    int             fail_line;
    int             records;
    spare_table_t   table_;
    int             releases[$];
    int             data_psect;
    int             last;
  } rexpect_t;

  function automatic rplan_t new_rplan(input spare_table_t start, input int lsect);
    rplan_t plan;
    plan.start              = start;
    plan.queued             = 1'b0;
    plan.psect              = lsect;
    plan.lsect              = lsect;
    plan.cand_valid         = 1'b0;
    plan.cand_lsect         = 0;
    plan.main_weak_erase    = 1'b0;
    plan.main_readback_line = NONE;
    plan.main_weak_line     = NONE;
    plan.back_double_line   = NONE;
    plan.back_timeout       = 1'b0;
    plan.double_line        = NONE;
    plan.reread_line        = NONE;
    plan.record_fails       = 1'b0;
    for (int spare = 0; spare < SPARES; spare++) begin
      plan.weak_erase[spare]    = 1'b0;
      plan.weak_line[spare]     = NONE;
      plan.readback_line[spare] = NONE;
    end
    return plan;
  endfunction

  function automatic rplan_t queued_rplan(input spare_table_t start, input int psect);
    rplan_t plan;
    plan        = new_rplan(start, 0);
    plan.queued = 1'b1;
    plan.psect  = psect;
    return plan;
  endfunction

  function automatic bit in_use(input spare_entry_t entry_in);
    return entry_in.state == SPARE_MAPPED || entry_in.state == SPARE_HOME;
  endfunction

  // first line at which a copy or its read-back fails, NONE when it passes
  function automatic int first_of(input int first, input int second);
    if (first == NONE) return second;
    if (second == NONE) return first;
    return first < second ? first : second;
  endfunction

  // Outcome of a refresh, worked out from the plan alone
  function automatic rexpect_t predict_refresh(input rplan_t plan, input int last_in);
    rexpect_t     result;
    spare_table_t work;
    int           home;
    int           spare;
    int           fail_at;
    bit           drop;
    bit           spare_ok;
    work               = plan.start;
    result.retired     = 0;
    result.records     = 0;
    result.fail_line   = 0;
    result.spare       = NONE;
    result.table_      = plan.start;
    result.last        = last_in;
    result.releases    = {};
    result.status      = REPAIR_OK;

    // resolution
    drop               = 1'b0;
    home               = NONE;
    result.lsect       = plan.lsect;
    if (plan.queued && plan.psect >= int'(PSECT_SPARE_BASE)) begin
      if (plan.psect >= int'(PSECT_INFO_BASE) || !in_use(
              work[plan.psect-int'(PSECT_SPARE_BASE)]
          )) begin
        drop = 1'b1;
      end else begin
        home         = plan.psect - int'(PSECT_SPARE_BASE);
        result.lsect = int'(work[home].lsect);
      end
    end else begin
      if (plan.queued) result.lsect = plan.psect;
      for (int index = 0; index < SPARES; index++) begin
        if (in_use(work[index]) && int'(work[index].lsect) == result.lsect) home = index;
      end
      if (plan.queued && home != NONE) drop = 1'b1;
    end
    if (plan.cand_valid && plan.cand_lsect == result.lsect) drop = 1'b1;
    result.result_lsect  = (drop && plan.queued) ? 0 : result.lsect;
    result.result_source = (home == NONE) ? result.lsect : int'(spare_psect(SPARE_W'(home)));
    result.data_psect    = result.result_source;
    if (drop) begin
      result.status = REPAIR_DROPPED;
      if (plan.queued) result.result_source = plan.psect;
      return result;
    end

    // L on spare j in state 3: straight home
    if (home != NONE && work[home].state == SPARE_HOME) begin
      result.spare = home;
      fail_at = first_of(plan.double_line, plan.reread_line);
      if (plan.main_weak_erase) begin
        work[home].state = SPARE_MAPPED;
        result.status = REPAIR_KEPT_ON_SPARE;
      end else if (fail_at != NONE && (plan.main_readback_line == NONE ||
                                       fail_at <= plan.main_readback_line)) begin
        result.status    = REPAIR_UNCORRECTABLE;
        result.fail_line = fail_at;
        return result;
      end else if (plan.main_readback_line != NONE) begin
        work[home].state = SPARE_MAPPED;
        result.status = REPAIR_KEPT_ON_SPARE;
      end else begin
        work[home].state = SPARE_FREE;
        result.releases.push_back(int'(spare_psect(SPARE_W'(home))));
        result.data_psect = result.lsect;
      end
      if (plan.record_fails) begin
        result.status = REPAIR_RECORD_ERROR;
        result.data_psect = result.result_source;
        return result;
      end
      result.records = 1;
      result.table_  = work;
      return result;
    end

    // a free spare in turn, until one passes its copy and read-back
    forever begin
      spare = NONE;
      for (int step = SPARES; step >= 1; step--) begin
        if (work[(result.last+step)%SPARES].state == SPARE_FREE) begin
          spare = (result.last + step) % SPARES;
        end
      end
      if (spare == NONE) begin
        result.status = REPAIR_NO_SPARE;
        if (result.retired != 0) begin
          for (int index = 0; index < SPARES; index++) begin
            if (work[index].state == SPARE_RETIRED && plan.start[index].state == SPARE_FREE) begin
              result.releases.push_back(int'(spare_psect(SPARE_W'(index))));
            end
          end
          result.records = 1;
          result.table_  = work;
        end
        return result;
      end
      result.last  = spare;
      result.spare = spare;
      spare_ok     = 1'b1;
      if (plan.weak_erase[spare]) begin
        spare_ok = 1'b0;
      end else begin
        if (plan.double_line != NONE && (plan.weak_line[spare] == NONE ||
                                         plan.double_line <= plan.weak_line[spare])) begin
          result.status    = REPAIR_UNCORRECTABLE;
          result.fail_line = plan.double_line;
          return result;
        end
        if (plan.weak_line[spare] != NONE) begin
          spare_ok = 1'b0;
        end else begin
          if (plan.reread_line != NONE && (plan.readback_line[spare] == NONE ||
                                           plan.reread_line <= plan.readback_line[spare])) begin
            result.status    = REPAIR_UNCORRECTABLE;
            result.fail_line = plan.reread_line;
            return result;
          end
          if (plan.readback_line[spare] != NONE) spare_ok = 1'b0;
        end
      end
      if (spare_ok) break;
      work[spare].state = SPARE_RETIRED;
      result.retired++;
    end

    for (int index = 0; index < SPARES; index++) begin
      if (work[index].state == SPARE_RETIRED && plan.start[index].state == SPARE_FREE) begin
        result.releases.push_back(int'(spare_psect(SPARE_W'(index))));
      end
    end

    // L on spare j in state 1: moved to the new spare, j freed
    if (home != NONE) begin
      work[spare] = entry(SPARE_MAPPED, result.lsect);
      work[home].state = SPARE_FREE;
      result.releases.push_back(int'(spare_psect(SPARE_W'(home))));
      if (plan.record_fails) begin
        result.status   = REPAIR_RECORD_ERROR;
        result.releases = {};
        return result;
      end
      result.records    = 1;
      result.table_     = work;
      result.data_psect = int'(spare_psect(SPARE_W'(spare)));
      return result;
    end

    // L on its main sector: out to the spare in state 3, then home
    work[spare] = entry(SPARE_HOME, result.lsect);
    result.releases.push_back(result.lsect);
    if (plan.record_fails) begin
      result.status   = REPAIR_RECORD_ERROR;
      result.releases = {};
      return result;
    end
    result.records    = 1;
    result.table_     = work;
    result.data_psect = int'(spare_psect(SPARE_W'(spare)));
    if (plan.back_timeout) begin
      result.status = REPAIR_FAILED_READ;
      return result;
    end
    fail_at = first_of(plan.main_weak_line, plan.main_readback_line);
    if (!plan.main_weak_erase && plan.back_double_line != NONE &&
        (fail_at == NONE || plan.back_double_line <= fail_at)) begin
      result.status    = REPAIR_UNCORRECTABLE;
      result.fail_line = plan.back_double_line;
      return result;
    end
    if (plan.main_weak_erase || fail_at != NONE) begin
      work[spare].state = SPARE_MAPPED;
      result.status = REPAIR_KEPT_ON_SPARE;
      result.records = 2;
      result.table_ = work;
      return result;
    end
    work[spare].state = SPARE_FREE;
    result.releases.push_back(int'(spare_psect(SPARE_W'(spare))));
    result.records    = 2;
    result.table_     = work;
    result.data_psect = result.lsect;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Disturb event monitor
  // ---------------------------------------------------------------------------
  int release_seen[$];
  int clear_seen[$];
  bit bank1_event = 1'b0;

  // The register block may take a queue head from the cycle after done, so
  // no sector that the command released or cleared may still be queued in
  // that cycle.
  int command_events[$];
  int still_queued[$];
  bit view_due = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      command_events = {};
      view_due       = 1'b0;
    end else begin
      if (view_due) begin
        for (int index = 0; index < REFRESH_QUEUE; index++) begin
          if (disturb_0.queue_valid[index] &&
              int'(disturb_0.queue_psect[index]) inside {command_events}) begin
            still_queued.push_back(int'(disturb_0.queue_psect[index]));
          end
        end
        command_events = {};
        view_due       = 1'b0;
      end
      if (disturb_0.release_valid) begin
        release_seen.push_back(int'(disturb_0.release_psect));
        command_events.push_back(int'(disturb_0.release_psect));
      end
      if (disturb_0.clear_valid) begin
        clear_seen.push_back(int'(disturb_0.clear_psect));
        command_events.push_back(int'(disturb_0.clear_psect));
      end
      if (disturb_1.release_valid || disturb_1.clear_valid) bank1_event = 1'b1;
      if (cmd.done) view_due = 1'b1;
    end
  end

  // counter word of a sector of bank 0
  task automatic read_count(input int psect, output disturb_word_t word);
    int waited;
    @(negedge clk);
    disturb_0.read_req   = 1'b1;
    disturb_0.read_psect = PSECT_W'(psect);
    @(negedge clk);
    disturb_0.read_req = 1'b0;
    waited = 0;
    while (!disturb_0.read_valid && waited < 32) begin
      @(negedge clk);
      waited++;
    end
    check(disturb_0.read_valid, $sformatf("counter of %0d read within 32 cycles", psect));
    word = disturb_0.read_word;
  endtask

  // A refresh that starts clears the counter of its source and that of the
  // sector L ends on when that differs, which the refresh has written.
  function automatic void expected_clears(input rexpect_t expected, output int clears[$]);
    clears = {};
    if (expected.status == REPAIR_DROPPED) return;
    clears.push_back(expected.result_source);
    if (expected.data_psect != expected.result_source) clears.push_back(expected.data_psect);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault injection while a refresh runs
  // ---------------------------------------------------------------------------
  // The first read of a sector other than the copy source starts a read-back,
  // which reads the destination before the source.
  task automatic wait_read(input int psect, input bit other);
    forever begin
      @(posedge clk);
      if (repair_rd_0.req_valid && repair_rd_0.req_ready &&
          ((int'(repair_rd_0.req_addr.psect) == psect) != other)) begin
        return;
      end
    end
  endtask

  function automatic codeword_t double_code(input line_t data);
    codeword_t code;
    int        first;
    code  = ref_model.encode(data);
    first = $urandom_range(0, CODE_W - 2);
    code[first] ^= 1'b1;
    code[first+1] ^= 1'b1;
    return code;
  endfunction

  // another valid codeword, so the line decodes clean but differs
  task automatic corrupt_line(input int psect, input int line, input bit make_double_error);
    line_t other;
    other = ~source_data[line];
    if (make_double_error) u_flash.preload_line(0, psect, line, double_code(source_data[line]));
    else u_flash.preload_line(0, psect, line, ref_model.encode(other));
  endtask

  // ---------------------------------------------------------------------------
  // One refresh from issue to checks
  // ---------------------------------------------------------------------------
  task automatic issue_refresh(input rplan_t plan, input int refresh_bank = 0);
    @(negedge clk);
    cmd.cmd_valid     = 1'b1;
    cmd.cmd_bank      = BANK_W'(refresh_bank);
    cmd.cmd_mode      = REPAIR_REFRESH;
    cmd.cmd_lsect     = LSECT_W'(plan.queued ? 0 : plan.lsect);
    cmd.cmd_queued    = plan.queued;
    cmd.cmd_psect     = PSECT_W'(plan.queued ? plan.psect : 0);
    cmd.cand_valid[0] = plan.cand_valid;
    cmd.cand_lsect[0] = LSECT_W'(plan.cand_lsect);
    #1ps;
    while (!cmd.cmd_ready) begin
      @(negedge clk);
      #1ps;
    end
    @(negedge clk);
    cmd.cmd_valid  = 1'b0;
    cmd.cmd_queued = 1'b0;
    cmd.cmd_psect  = '0;
  endtask

  task automatic run_refresh(input string name, input rplan_t plan, input bit check_lines,
                             output rexpect_t expected);
    spare_table_t table_before;
    int           seq_before;
    int           erases_before;
    int           progs_before;
    bit           finished;
    int           releases      [$];
    int           wanted        [$];
    int           clears        [$];
    disturb_word_t word;
    expected      = predict_refresh(plan, model_last);
    table_before  = rec_regs.table_;
    seq_before    = int'(rec_regs.seq);
    erases_before = erase_accepts;
    progs_before  = prog_accepts;
    check(table_before == plan.start, $sformatf("%s: booted table equals the plan", name));
    release_seen = {};
    clear_seen   = {};
    still_queued = {};

    fork
      begin
        // faults that appear only after the copy
        if (plan.reread_line != NONE) begin
          wait_read(expected.result_source, 1'b1);
          corrupt_line(expected.result_source, plan.reread_line, 1'b1);
        end
        for (int spare = 0; spare < SPARES; spare++) begin
          if (plan.readback_line[spare] != NONE) begin
            fork
              automatic int target = spare;
              begin
                wait_read(int'(spare_psect(SPARE_W'(target))), 1'b0);
                corrupt_line(int'(spare_psect(SPARE_W'(target))), plan.readback_line[target],
                             target % 2 == 1);
              end
            join_none
          end
        end
        if (plan.back_timeout) begin
          while (int'(rec_regs.seq) == seq_before) @(negedge clk);
          u_flash.set_settle_stuck(0, 1'b1);
        end
        if (plan.back_double_line != NONE) begin
          while (int'(rec_regs.seq) == seq_before) @(negedge clk);
          corrupt_line(int'(spare_psect(SPARE_W'(expected.spare))), plan.back_double_line, 1'b1);
        end
        if (plan.main_readback_line != NONE) begin
          // a main source is read back as a destination after the first record
          if (expected.result_source == expected.lsect) begin
            while (int'(rec_regs.seq) == seq_before) @(negedge clk);
          end
          wait_read(expected.lsect, 1'b0);
          corrupt_line(expected.lsect, plan.main_readback_line, 1'b0);
        end
      end
    join_none
    issue_refresh(plan);
    wait_done(name, 0, expected.status == REPAIR_DROPPED ? 0 : expected.lsect, finished,
              expected.status == REPAIR_DROPPED);
    disable fork;
    u_flash.set_settle_stuck(0, 1'b0);
    if (!finished) return;

    check(cmd.status == expected.status, $sformatf(
          "%s: status %s, expected %s", name, cmd.status.name(), expected.status.name()));
    check(int'(cmd.retired) == expected.retired, $sformatf(
          "%s: retired %0d, expected %0d", name, cmd.retired, expected.retired));
    check(int'(cmd.result_lsect) == expected.result_lsect, $sformatf(
          "%s: result sector %0d, expected %0d", name, cmd.result_lsect, expected.result_lsect));
    if (expected.status != REPAIR_DROPPED || !plan.queued) begin
      check(int'(cmd.result_source) == expected.result_source, $sformatf(
            "%s: result source %0d, expected %0d", name, cmd.result_source, expected.result_source
            ));
    end
    if (expected.status inside {REPAIR_OK, REPAIR_KEPT_ON_SPARE}) begin
      check(int'(cmd.spare) == expected.spare, $sformatf(
            "%s: spare %0d, expected %0d", name, cmd.spare, expected.spare));
    end
    if (expected.status == REPAIR_UNCORRECTABLE) begin
      check(int'(cmd.fail_line) == expected.fail_line, $sformatf(
            "%s: fail line %0d, expected %0d", name, cmd.fail_line, expected.fail_line));
    end
    check(int'(rec_regs.seq) == seq_before + expected.records, $sformatf(
          "%s: %0d records written, expected %0d",
          name,
          int'(rec_regs.seq) - seq_before,
          expected.records
          ));
    check(rec_regs.table_ == expected.table_, $sformatf("%s: spare table", name));
    if (expected.status == REPAIR_DROPPED) begin
      check(erase_accepts == erases_before && prog_accepts == progs_before, $sformatf(
            "%s: no program or erase", name));
    end

    // events of bank 0 against the model, in any order
    repeat (2) @(negedge clk);
    releases = release_seen;
    wanted   = expected.releases;
    releases.sort();
    wanted.sort();
    check(releases == wanted, $sformatf("%s: releases %p, expected %p", name, releases, wanted));
    expected_clears(expected, wanted);
    clears = clear_seen;
    clears.sort();
    wanted.sort();
    check(clears == wanted, $sformatf("%s: clears %p, expected %p", name, clears, wanted));
    check(still_queued.size() == 0, $sformatf(
          "%s: released or cleared sectors %p still queued after done", name, still_queued));
    check(!bank1_event, $sformatf("%s: no event on bank 1", name));

    // no read of a cleared sector follows its clear
    if (disturb_0.threshold != '0) begin
      foreach (wanted[index]) begin
        read_count(wanted[index], word);
        check(word == '0, $sformatf(
              "%s: counter of cleared sector %0d is %0d, pending %0b, expected 0 and not queued",
              name, wanted[index], word.count, word.pending));
      end
    end

    check_cam_at(name, expected.lsect, expected.data_psect);
    if (check_lines && expected.status != REPAIR_DROPPED)
      check_data(name, expected.lsect, NONE, '0);
    model_last = expected.last;
    $display("%s: %s, spare %0d, retired %0d, records %0d", name, cmd.status.name(), cmd.spare,
             cmd.retired, int'(rec_regs.seq) - seq_before);
  endtask

  task automatic check_cam_at(input string name, input int lsect, input int expected);
    int psect;
    lookup(lsect, psect);
    check(psect == expected, $sformatf(
          "%s: CAM maps sector %0d to %0d, expected %0d", name, lsect, psect, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Refresh cases
  // ---------------------------------------------------------------------------
  expect_t expect_relocation;
  bit      relocation_finished;

  // A main-sector refresh goes out to spare 0 and home, the next takes spare
  // 1, and a relocation after them still takes the lowest free spare.
  task automatic case_refresh_main();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    plan_t        relocation;
    fresh_array();
    fill_sector(33, 60);
    boot("refresh main");
    plan = new_rplan('0, 33);
    run_refresh("refresh main", plan, 1'b1, expected);

    fill_sector(34, 60);
    plan = new_rplan(expected.table_, 34);
    run_refresh("refresh main second", plan, 1'b1, expected);
    check(expected.spare == 1, "refresh main second: model takes spare 1");

    fill_sector(35, 30);
    relocation = new_plan(expected.table_, 35, REPAIR_COPY);
    run_repair_live("relocation after refreshes", relocation, '0, 1'b1, expect_relocation,
                    relocation_finished);
    check(expect_relocation.spare == 0, "relocation after refreshes: model takes spare 0");

    // the spare table survives a reboot, and the turn starts again at 7
    start = expect_relocation.table_;
    fill_sector(36, 30);
    boot("refresh main reboot");
    plan = new_rplan(start, 36);
    run_refresh("refresh after a reboot", plan, 1'b1, expected);
  endtask

  // turn past mapped and retired spares, wrapping
  task automatic case_refresh_rotation();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[0] = entry(SPARE_MAPPED, 100);
    start[1] = entry(SPARE_RETIRED, 0);
    start[3] = entry(SPARE_MAPPED, 101);
    write_log(0, 1, start);
    boot("refresh rotation");
    fill_sector(40, 30);
    plan = new_rplan(start, 40);
    run_refresh("refresh rotation first", plan, 1'b1, expected);
    check(expected.spare == 2, "refresh rotation first: model takes spare 2");
    fill_sector(41, 30);
    plan = new_rplan(expected.table_, 41);
    run_refresh("refresh rotation second", plan, 1'b1, expected);
    check(expected.spare == 4, "refresh rotation second: model takes spare 4");
  endtask

  // L on a spare in state 3 goes home over a main sector left partly written
  task automatic case_refresh_home();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[4] = entry(SPARE_HOME, 50);
    write_log(0, 1, start);
    fill_sector(50, 20);
    fill_sector(int'(spare_psect(4)), 50);
    boot("refresh home");
    plan = new_rplan(start, 50);
    run_refresh("refresh home", plan, 1'b1, expected);
  endtask

  // L on a spare in state 1 moves to a new spare, from the queue by spare id
  task automatic case_refresh_mapped();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[2] = entry(SPARE_MAPPED, 60);
    start[0] = entry(SPARE_MAPPED, 61);
    write_log(0, 1, start);
    fill_sector(int'(spare_psect(2)), 50);
    boot("refresh mapped");
    plan = queued_rplan(start, int'(spare_psect(2)));
    run_refresh("refresh mapped queued", plan, 1'b1, expected);
    check(expected.spare == 1, "refresh mapped queued: model takes spare 1");
  endtask

  // queue entries and candidates that end at once
  task automatic case_refresh_drop();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[0] = entry(SPARE_MAPPED, 70);
    start[1] = entry(SPARE_RETIRED, 0);
    start[2] = entry(SPARE_HOME, 72);
    write_log(0, 1, start);
    boot("refresh drop");
    prog_accepts = 0;
    plan = queued_rplan(start, 70);
    run_refresh("drop queued main on a spare", plan, 1'b0, expected);
    plan = queued_rplan(start, 72);
    run_refresh("drop queued main on a state-3 spare", plan, 1'b0, expected);
    plan = queued_rplan(start, int'(spare_psect(1)));
    run_refresh("drop queued retired spare", plan, 1'b0, expected);
    plan = queued_rplan(start, int'(spare_psect(5)));
    run_refresh("drop queued free spare", plan, 1'b0, expected);
    plan = queued_rplan(start, int'(PSECT_INFO_BASE));
    run_refresh("drop queued information sector", plan, 1'b0, expected);
    plan = new_rplan(start, 75);
    plan.cand_valid = 1'b1;
    plan.cand_lsect = 75;
    run_refresh("drop manual candidate", plan, 1'b0, expected);
    plan = queued_rplan(start, int'(spare_psect(0)));
    plan.cand_valid = 1'b1;
    plan.cand_lsect = 70;
    run_refresh("drop queued spare candidate", plan, 1'b0, expected);
    cmd.cand_valid = '0;
    check(erase_accepts == 0 && prog_accepts == 0, "drops: no program or erase");
  endtask

  // spares that fail their erase, program or read-back retire in turn
  task automatic case_refresh_weak_spares();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    fill_sector(80, 40);
    force_line(80, 300);
    force_line(80, 301);
    weak_erase_spare(0);
    weak_program_spare(1, 300);
    boot("refresh weak spares");
    plan                  = new_rplan('0, 80);
    plan.weak_erase[0]    = 1'b1;
    plan.weak_line[1]     = 300;
    plan.readback_line[2] = 301;
    plan.readback_line[3] = 300;
    run_refresh("refresh weak spares", plan, 1'b1, expected);
    check(expected.retired == 4 && expected.spare == 4, "refresh weak spares: model retires four");

    // read-back mismatch on the new spare of a state-1 sector
    fresh_array();
    start    = '0;
    start[4] = entry(SPARE_MAPPED, 81);
    start[5] = entry(SPARE_RETIRED, 0);
    write_log(0, 1, start);
    fill_sector(int'(spare_psect(4)), 40);
    force_line(int'(spare_psect(4)), 302);
    boot("refresh weak read-back");
    plan = new_rplan(start, 81);
    plan.readback_line[0] = 302;
    run_refresh("refresh mapped read-back mismatch", plan, 1'b1, expected);
  endtask

  // main sector failures keep L on its spare in state 1
  task automatic case_refresh_kept();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    fill_sector(90, 40);
    u_flash.stick_cell(0, 90, 5, 3, 150.0);
    boot("refresh kept erase");
    plan = new_rplan('0, 90);
    plan.main_weak_erase = 1'b1;
    run_refresh("refresh kept on erase", plan, 1'b1, expected);

    fresh_array();
    start    = '0;
    start[5] = entry(SPARE_HOME, 91);
    write_log(0, 1, start);
    fill_sector(int'(spare_psect(5)), 40);
    force_line(int'(spare_psect(5)), 310);
    boot("refresh kept read-back");
    plan = new_rplan(start, 91);
    plan.main_readback_line = 310;
    run_refresh("refresh home kept on read-back", plan, 1'b1, expected);

    fresh_array();
    fill_sector(92, 40);
    force_line(92, 320);
    boot("refresh main kept read-back");
    plan = new_rplan('0, 92);
    plan.main_readback_line = 320;
    run_refresh("refresh main kept on read-back", plan, 1'b1, expected);
  endtask

  // A double error in the spare read by the copy back leaves L on it in
  // state 3, as does a time-out. A main sector that exhausts a program keeps
  // L on the spare.
  task automatic case_refresh_copy_back();
    rplan_t   plan;
    rexpect_t expected;
    fresh_array();
    fill_sector(130, 40);
    force_line(130, 200);
    boot("refresh copy back double");
    plan = new_rplan('0, 130);
    plan.back_double_line = 200;
    run_refresh("refresh copy back double", plan, 1'b0, expected);

    plan = new_rplan(expected.table_, 130);
    plan.double_line = 200;
    run_refresh("refresh home after a cut copy back", plan, 1'b0, expected);
    check(expected.status == REPAIR_UNCORRECTABLE, "copy back double: model keeps the double");

    // no settle once L is on the spare: the erase of the main sector times out
    fresh_array();
    fill_sector(132, 40);
    boot("refresh copy back time-out");
    plan = new_rplan('0, 132);
    plan.back_timeout = 1'b1;
    run_refresh("refresh copy back time-out", plan, 1'b1, expected);

    fresh_array();
    fill_sector(131, 40);
    force_line(131, 210);
    weak_program_psect(131, 210);
    boot("refresh main program");
    plan = new_rplan('0, 131);
    plan.main_weak_line = 210;
    run_refresh("refresh kept on program", plan, 1'b1, expected);
  endtask

  task automatic case_refresh_no_spare();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    for (int spare = 0; spare < SPARES; spare++) start[spare] = entry(SPARE_MAPPED, 200 + spare);
    start[3] = entry(SPARE_RETIRED, 0);
    start[6] = entry(SPARE_FREE, 0);
    write_log(0, 2, start);
    fill_sector(100, 20);
    weak_erase_spare(6);
    boot("refresh no spare");
    plan = new_rplan(start, 100);
    plan.weak_erase[6] = 1'b1;
    run_refresh("refresh no spare after a retirement", plan, 1'b0, expected);
    plan = new_rplan(expected.table_, 100);
    run_refresh("refresh no spare", plan, 1'b0, expected);
  endtask

  task automatic case_refresh_double();
    rplan_t   plan;
    rexpect_t expected;
    fresh_array();
    fill_sector(110, 30);
    make_double(110, 250);
    boot("refresh double");
    plan = new_rplan('0, 110);
    plan.double_line = 250;
    run_refresh("refresh double in copy", plan, 1'b0, expected);

    fresh_array();
    fill_sector(111, 30);
    force_line(111, 260);
    boot("refresh double in re-read");
    plan = new_rplan('0, 111);
    plan.reread_line = 260;
    run_refresh("refresh double in re-read", plan, 1'b0, expected);
  endtask

  // The full log of case_refused fails the compaction of the first record.
  task automatic case_refresh_record_error();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    start    = '0;
    start[1] = entry(SPARE_MAPPED, 120);
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      start[0] = entry(SPARE_MAPPED, slot);
      write_log(slot, slot + 1, start);
    end
    u_flash.stick_cell(0, PSECT_INFO_BASE + 1, OTHER_STUCK_LINE, 5, 200.0);
    fill_sector(int'(spare_psect(1)), 30);
    boot("refresh record error");
    plan = new_rplan(start, 120);
    plan.record_fails = 1'b1;
    run_refresh("refresh record error", plan, 1'b1, expected);
    check(rec_regs.rec_error, "refresh record error: record error set");
  endtask

  // With a threshold below the reads of one copy, the refresh's own reads
  // queue its source and every sector it writes. Each must have left the
  // queue by the cycle after done, and the end sector's counter must be 0.
  task automatic case_refresh_queue_view();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    fresh_array();
    fill_sector(140, 40);
    boot("refresh queue view main");
    disturb_0.threshold = DISTURB_COUNT_W'(8);
    plan = new_rplan('0, 140);
    run_refresh("queue view of a main-sector refresh", plan, 1'b1, expected);

    fresh_array();
    start    = '0;
    start[2] = entry(SPARE_MAPPED, 141);
    write_log(0, 1, start);
    fill_sector(int'(spare_psect(2)), 40);
    boot("refresh queue view mapped");
    plan = new_rplan(start, 141);
    run_refresh("queue view of a state-1 move", plan, 1'b1, expected);

    fresh_array();
    start    = '0;
    start[4] = entry(SPARE_HOME, 142);
    write_log(0, 1, start);
    fill_sector(int'(spare_psect(4)), 40);
    boot("refresh queue view home");
    plan = new_rplan(start, 142);
    run_refresh("queue view of a state-3 home", plan, 1'b1, expected);

    fresh_array();
    fill_sector(143, 40);
    force_line(143, 330);
    boot("refresh queue view kept");
    plan = new_rplan('0, 143);
    plan.main_readback_line = 330;
    run_refresh("queue view of a main sector kept on its spare", plan, 1'b1, expected);
    disturb_0.threshold = '0;
  endtask


  // ---------------------------------------------------------------------------
  // BCH-mode cases on bank 1
  // ---------------------------------------------------------------------------
  // Source pairs are written into the pair bank stand-in as codewords of the
  // reference encoder with cells flipped, and every destination pair must
  // hold the reference codeword of the source data afterwards.
  localparam int PAIRS = LINES / 2;
  localparam int PAIR_CELLS = 2 * CODE_W;

  cbr_bch_pkg::pair_data_t pair_source[PAIRS];

  function automatic ref_pair_t flip_cells(input ref_pair_t code, input int count);
    int  taken   [$];
    int  position;
    bit  repeated;
    while (taken.size() < count) begin
      position = $urandom_range(0, PAIR_CELLS - 1);
      repeated = 1'b0;
      foreach (taken[index]) if (taken[index] == position) repeated = 1'b1;
      if (!repeated) taken.push_back(position);
    end
    foreach (taken[index]) code[taken[index]/CODE_W][taken[index]%CODE_W] ^= 1'b1;
    return code;
  endfunction

  function automatic ref_pair_t uncorrectable_code(input cbr_bch_pkg::pair_data_t data);
    ref_pair_t       code;
    ref_bch_result_t result;
    do begin
      code   = flip_cells(ref_bch_encode(data), 3);
      result = ref_bch_decode(code);
    end while (!result.uncorrectable);
    return code;
  endfunction

  // Pairs carry random data with the given density, the rest stay erased,
  // and every pair gets the given number of flipped cells.
  task automatic fill_pairs(input int psect, input int percent, input int flips);
    for (int pair = 0; pair < PAIRS; pair++) begin
      if ($urandom_range(0, 99) < percent) pair_source[pair] = {random_line(), random_line()};
      else pair_source[pair] = '1;
      u_pair_bank.write_pair(psect, 2 * pair, flip_cells(ref_bch_encode(pair_source[pair]), flips));
    end
  endtask

  task automatic make_uncorrectable_pair(input int psect, input int pair);
    u_pair_bank.write_pair(psect, 2 * pair, uncorrectable_code(pair_source[pair]));
  endtask

  // a clean start of the engine, with bank 1 open and holding the given table
  task automatic open_pair_bank(input string name, input spare_table_t start);
    fresh_array();
    u_pair_bank.store_ready = 1'b0;
    boot(name);
    u_pair_bank.clear();
    u_pair_bank.table_q     = start;
    u_pair_bank.store_ready = 1'b1;
    watch_bank1             = 1'b0;
  endtask

  task automatic close_pair_bank(input string name);
    check(u_pair_bank.errors == 0, $sformatf(
          "%s: %0d faults seen by the pair bank", name, u_pair_bank.errors));
    u_pair_bank.store_ready = 1'b0;
  endtask

  // Every destination pair against the reference codeword of its data, and
  // one pair program for each pair of the destination that is not all ones.
  task automatic check_pairs(input string name, input int psect, input int patch_pair,
                             input cbr_bch_pkg::pair_data_t patch);
    cbr_bch_pkg::pair_data_t want;
    int                      wrong;
    int                      programs;
    int                      bad_programs;
    int                      needed;
    wrong        = 0;
    programs     = 0;
    bad_programs = 0;
    needed       = 0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      want = (pair == patch_pair) ? patch : pair_source[pair];
      if (want != '1) needed++;
      if (u_pair_bank.read_pair(psect, 2 * pair) != ref_bch_encode(want)) begin
        if (wrong == 0) $display("%s: pair %0d of sector %0d differs from the source", name, pair,
                                 psect);
        wrong++;
      end
    end
    foreach (u_pair_bank.program_log[index]) begin
      if (u_pair_bank.program_log[index].psect == psect) begin
        programs++;
        want = (u_pair_bank.program_log[index].line / 2 == patch_pair) ? patch :
            pair_source[u_pair_bank.program_log[index].line/2];
        if ({u_pair_bank.program_log[index].data_hi, u_pair_bank.program_log[index].data} != want ||
            want == '1) begin
          bad_programs++;
        end
      end
    end
    check(wrong == 0, $sformatf("%s: %0d pairs differ from the source", name, wrong));
    check(programs == needed, $sformatf(
          "%s: %0d pair programs, expected %0d", name, programs, needed));
    check(bad_programs == 0, $sformatf(
          "%s: %0d pair programs with other data than the corrected source", name, bad_programs));
  endtask

  task automatic check_pair_outcome(input string name, input repair_status_e status,
                                    input int spare, input int retired, input int fail_line,
                                    input bit record, input spare_table_t table_after,
                                    input int records_before);
    check(cmd.status == status, $sformatf(
          "%s: status %s, expected %s", name, cmd.status.name(), status.name()));
    check(int'(cmd.retired) == retired, $sformatf(
          "%s: retired %0d, expected %0d", name, cmd.retired, retired));
    if (status == REPAIR_OK) begin
      check(int'(cmd.spare) == spare, $sformatf(
            "%s: spare %0d, expected %0d", name, cmd.spare, spare));
    end
    if (status == REPAIR_UNCORRECTABLE) begin
      check(int'(cmd.fail_line) == fail_line, $sformatf(
            "%s: fail line %0d, expected %0d", name, cmd.fail_line, fail_line));
    end
    check(u_pair_bank.table_q == table_after, $sformatf("%s: spare table of bank 1", name));
    check(u_pair_bank.records == records_before + int'(record), $sformatf(
          "%s: %0d records, expected %0d", name, u_pair_bank.records - records_before,
          int'(record)));
  endtask

  task automatic run_pair_repair(input string name, input plan_t plan, input int patch_line,
                                 input cbr_bch_pkg::pair_data_t patch);
    expect_t expected;
    bit      finished;
    int      records_before;
    expected       = predict(plan);
    records_before = u_pair_bank.records;
    issue(1, plan.lsect, plan.mode, patch_line, patch[DATA_W-1:0], patch[2*DATA_W-1:DATA_W]);
    wait_done(name, 1, plan.lsect, finished);
    if (!finished) return;
    check_pair_outcome(name, expected.status, expected.spare, expected.retired, expected.fail_line,
                       expected.record, expected.table_, records_before);
    if (expected.status == REPAIR_OK) begin
      check_pairs(name, int'(spare_psect(SPARE_W'(expected.spare))),
                  patch_line < 0 ? NONE : patch_line / 2, patch);
      // a copy that starts over on another spare reads the source again
      if (expected.retired == 0) begin
        check(u_pair_bank.pair_reads == PAIRS, $sformatf(
              "%s: %0d pair reads, expected %0d", name, u_pair_bank.pair_reads, PAIRS));
      end
    end
    $display("%s: %s, spare %0d, retired %0d", name, cmd.status.name(), cmd.spare, cmd.retired);
  endtask

  // Two flipped cells in every pair, erased pairs included, are corrected
  // and the corrected pairs are programmed. Pairs 5 and 6 have one line
  // erased, so they still need a program.
  task automatic case_pair_copy();
    plan_t plan;
    open_pair_bank("pair copy", '0);
    fill_pairs(40, 70, 2);

    // one line of the pair erased and the other written
    pair_source[5] = {random_line(), {DATA_W{1'b1}}};
    pair_source[6] = {{DATA_W{1'b1}}, random_line()};
    for (int pair = 5; pair <= 6; pair++) begin
      u_pair_bank.write_pair(40, 2 * pair, flip_cells(ref_bch_encode(pair_source[pair]), 2));
    end
    plan = new_plan('0, 40, REPAIR_COPY);
    run_pair_repair("pair copy", plan, NONE, '0);
    close_pair_bank("pair copy");
  endtask

  task automatic case_pair_uncorrectable();
    plan_t        plan;
    spare_table_t start;
    start    = '0;
    start[0] = entry(SPARE_RETIRED, 0);
    open_pair_bank("pair uncorrectable", start);
    fill_pairs(41, 70, 1);
    pair_source[77] = {random_line(), random_line()};
    make_uncorrectable_pair(41, 77);
    plan             = new_plan(start, 41, REPAIR_COPY);
    plan.double_line = 2 * 77;
    run_pair_repair("pair uncorrectable", plan, NONE, '0);
    foreach (u_pair_bank.program_log[index]) begin
      check(u_pair_bank.program_log[index].line < 2 * 77, $sformatf(
            "pair uncorrectable: program at line %0d after the failing pair",
            u_pair_bank.program_log[index].line));
    end
    close_pair_bank("pair uncorrectable");
  endtask

  // The patch names the odd line of its pair, whose source is uncorrectable,
  // and the whole pair comes from the command data.
  task automatic case_pair_patch();
    plan_t                   plan;
    cbr_bch_pkg::pair_data_t patch;
    open_pair_bank("pair patch", '0);
    fill_pairs(42, 60, 2);
    make_uncorrectable_pair(42, 50);
    patch           = {random_line(), random_line()};
    plan            = new_plan('0, 42, REPAIR_PATCH);
    plan.patch_line = 2 * 50 + 1;
    run_pair_repair("pair patch", plan, 2 * 50 + 1, patch);
    close_pair_bank("pair patch");
  endtask

  // The refresh of a sector on spare 0 writes spare 1 next. Its pair 90 reads
  // back as other data, so spare 1 retires and spare 2 takes the sector.
  task automatic case_pair_refresh_readback();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    bit           finished;
    int           records_before;
    start    = '0;
    start[0] = entry(SPARE_MAPPED, 60);
    open_pair_bank("pair refresh", start);
    fill_pairs(int'(spare_psect(SPARE_W'(0))), 70, 2);
    pair_source[90]                  = {random_line(), random_line()};
    u_pair_bank.write_pair(int'(spare_psect(SPARE_W'(0))), 2 * 90,
                           flip_cells(ref_bch_encode(pair_source[90]), 2));
    u_pair_bank.decay_psect          = int'(spare_psect(SPARE_W'(1)));
    u_pair_bank.decay_line           = 2 * 90;
    plan                             = new_rplan(start, 60);
    plan.readback_line[1]            = 2 * 90;
    expected                         = predict_refresh(plan, SPARES - 1);
    records_before                   = u_pair_bank.records;
    issue_refresh(plan, 1);
    wait_done("pair refresh", 1, 60, finished);
    if (finished) begin
      check_pair_outcome("pair refresh", expected.status, expected.spare, expected.retired,
                         expected.fail_line, expected.records != 0, expected.table_,
                         records_before);
      if (expected.status == REPAIR_OK) begin
        check_pairs("pair refresh", int'(spare_psect(SPARE_W'(expected.spare))), NONE, '0);
      end
      $display("pair refresh: %s, spare %0d, retired %0d", cmd.status.name(), cmd.spare,
               cmd.retired);
    end
    close_pair_bank("pair refresh");
  endtask

  // Spare 0 fails its erase and spare 1 exhausts the program of pair 30, so
  // both retire and spare 2 takes the sector.
  task automatic case_pair_weak_spares();
    plan_t plan;
    open_pair_bank("pair weak spares", '0);
    fill_pairs(43, 70, 2);
    pair_source[30] = {random_line(), random_line()};
    u_pair_bank.write_pair(43, 2 * 30, flip_cells(ref_bch_encode(pair_source[30]), 1));
    u_pair_bank.weak_erase_psect = int'(spare_psect(SPARE_W'(0)));
    u_pair_bank.weak_psect       = int'(spare_psect(SPARE_W'(1)));
    u_pair_bank.weak_line        = 2 * 30;
    plan                         = new_plan('0, 43, REPAIR_COPY);
    plan.weak_erase[0]           = 1'b1;
    plan.weak_line[1]            = 2 * 30;
    run_pair_repair("pair weak spares", plan, NONE, '0);
    close_pair_bank("pair weak spares");
  endtask

  // A main sector goes to a spare in state 3 and back, by pairs both ways.
  task automatic case_pair_refresh_main();
    rplan_t   plan;
    rexpect_t expected;
    bit       finished;
    int       records_before;
    open_pair_bank("pair refresh main", '0);
    fill_pairs(70, 70, 2);
    plan           = new_rplan('0, 70);
    expected       = predict_refresh(plan, SPARES - 1);
    records_before = u_pair_bank.records;
    issue_refresh(plan, 1);
    wait_done("pair refresh main", 1, 70, finished);
    if (finished) begin
      check_pair_outcome("pair refresh main", expected.status, expected.spare, expected.retired,
                         expected.fail_line, 1'b0, expected.table_,
                         records_before + expected.records);
      check(expected.data_psect == 70, "pair refresh main: model ends on the main sector");
      if (expected.status == REPAIR_OK) check_pairs("pair refresh main", 70, NONE, '0);
      $display("pair refresh main: %s, spare %0d, retired %0d, records %0d", cmd.status.name(),
               cmd.spare, cmd.retired, u_pair_bank.records - records_before);
    end
    close_pair_bank("pair refresh main");
  endtask

  // The destination pair 10 of spare 0 reads back uncorrectable, so spare 0
  // retires and spare 1 takes the sector.
  task automatic case_pair_refresh_destination();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    bit           finished;
    int           records_before;
    start    = '0;
    start[3] = entry(SPARE_MAPPED, 61);
    open_pair_bank("pair refresh destination", start);
    fill_pairs(int'(spare_psect(SPARE_W'(3))), 70, 2);
    pair_source[10] = {random_line(), random_line()};
    u_pair_bank.write_pair(int'(spare_psect(SPARE_W'(3))), 2 * 10,
                           flip_cells(ref_bch_encode(pair_source[10]), 2));
    u_pair_bank.decay_psect         = int'(spare_psect(SPARE_W'(0)));
    u_pair_bank.decay_line          = 2 * 10;
    u_pair_bank.decay_uncorrectable = 1'b1;
    plan                            = new_rplan(start, 61);
    plan.readback_line[0]           = 2 * 10;
    expected                        = predict_refresh(plan, SPARES - 1);
    records_before                  = u_pair_bank.records;
    issue_refresh(plan, 1);
    wait_done("pair refresh destination", 1, 61, finished);
    if (finished) begin
      check_pair_outcome("pair refresh destination", expected.status, expected.spare,
                         expected.retired, expected.fail_line, expected.records != 0,
                         expected.table_, records_before);
      if (expected.status == REPAIR_OK) begin
        check_pairs("pair refresh destination", int'(spare_psect(SPARE_W'(expected.spare))), NONE,
                    '0);
      end
      $display("pair refresh destination: %s, spare %0d, retired %0d", cmd.status.name(), cmd.spare,
               cmd.retired);
    end
    close_pair_bank("pair refresh destination");
  endtask

  // Source pair 100 turns uncorrectable after the copy read it, so the
  // read-back meets it again and the refresh ends UNCORRECTABLE at line 200.
  task automatic case_pair_refresh_reread();
    rplan_t       plan;
    rexpect_t     expected;
    spare_table_t start;
    bit           finished;
    int           records_before;
    start    = '0;
    start[0] = entry(SPARE_MAPPED, 62);
    open_pair_bank("pair refresh re-read", start);
    fill_pairs(int'(spare_psect(SPARE_W'(0))), 70, 1);
    u_pair_bank.spoil_psect = int'(spare_psect(SPARE_W'(0)));
    u_pair_bank.spoil_line  = 2 * 100;
    plan                    = new_rplan(start, 62);
    plan.reread_line        = 2 * 100;
    expected                = predict_refresh(plan, SPARES - 1);
    records_before          = u_pair_bank.records;
    issue_refresh(plan, 1);
    wait_done("pair refresh re-read", 1, 62, finished);
    if (finished) begin
      check_pair_outcome("pair refresh re-read", expected.status, expected.spare,
                         expected.retired, expected.fail_line, expected.records != 0,
                         expected.table_, records_before);
      $display("pair refresh re-read: %s, fail line %0d", cmd.status.name(), cmd.fail_line);
    end
    close_pair_bank("pair refresh re-read");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg             = CFG_RESET;
    cfg.rd_wait     = RD_WAIT_W'(FAST_RD_WAIT);
    cfg.erase_pulse = PULSE_W'(ERASE_PULSE);
    u_flash.set_access_time(5ns);
    u_flash.set_settle_time(20ns);
    u_flash.set_hv_ramp(100ns);
    u_flash.set_full_pulses(int'(PROG_PULSE_RESET), ERASE_PULSE);
    u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);

    case_refused();
    case_no_spare();
    case_last_spare_weak();
    case_no_copy();
    case_double();
    case_patch();
    case_weak_erase();
    case_weak_program();
    case_rerepair();
    case_reset_record(0, 1'b0);
    case_reset_record(1, 1'b1);
    case_reset_record(2, 1'b0);
    case_reset_copy();
    case_plain_copy();
    case_nominal_moving();
    case_last_line_erased();
    case_refresh_drop();
    case_refresh_main();
    case_refresh_rotation();
    case_refresh_home();
    case_refresh_mapped();
    case_refresh_weak_spares();
    case_refresh_kept();
    case_refresh_copy_back();
    case_refresh_no_spare();
    case_refresh_double();
    case_refresh_record_error();
    case_refresh_queue_view();
    case_pair_copy();
    case_pair_uncorrectable();
    case_pair_patch();
    case_pair_refresh_readback();
    case_pair_weak_spares();
    case_pair_refresh_main();
    case_pair_refresh_destination();
    case_pair_refresh_reread();

    check(u_flash.protocol_errors == 0, "macro protocol errors");
    if (errors == 0) $display("PASS cbr_repair_tb: %0d checks", checks);
    else $display("FAIL cbr_repair_tb: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
