// =============================================================================
// cbr_repair_tb.sv : relocation engine unit testbench on one real bank
// =============================================================================

module cbr_repair_tb;
  import cbr_pkg::*;
  import cbr_flash_dpi_pkg::*;
  import cbr_ref_pkg::*;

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

  assign disturb_0.cleared = 1'b1;
  assign disturb_1.cleared = 1'b1;

  cbr_repair u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .bank_nominal(repair_nominal),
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
      .swap_invalidate(cam_upd_0.swapped),
      .rec_hold       (rec_regs.busy & rec_regs.ready),
      .repair_hold    (repair_hold[0]),
      .macro          (macro),
      .host           (host),
      .rec_rd         (rec_rd),
      .repair_rd      (repair_rd_0),
      .bist_rd        (bist_rd),
      .test_rd        (test_rd),
      .rec_pe         (rec_pe),
      .repair_pe      (repair_pe_0),
      .user_pe        (user_pe),
      .erase_ok       (),
      .erase_psect    ()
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
  // Bank 1 stand-ins: never ready, never answers
  // ---------------------------------------------------------------------------
  assign repair_rd_1.req_ready     = 1'b0;
  assign repair_rd_1.rsp_valid     = 1'b0;
  assign repair_rd_1.rsp_status    = RSP_OK;
  assign repair_rd_1.rsp_raw       = '0;
  assign repair_rd_1.rsp_voted     = '0;
  assign repair_rd_1.rsp_data      = '0;
  assign repair_rd_1.rsp_single    = 1'b0;
  assign repair_rd_1.rsp_double    = 1'b0;
  assign repair_rd_1.rsp_syndrome  = '0;

  assign repair_pe_1.cmd_ready     = 1'b0;
  assign repair_pe_1.busy          = 1'b0;
  assign repair_pe_1.done          = 1'b0;
  assign repair_pe_1.status        = PE_OK;
  assign repair_pe_1.pulses        = '0;

  assign rec_repair_1.cmd_ready    = 1'b0;
  assign rec_repair_1.done         = 1'b0;
  assign rec_repair_1.committed    = 1'b0;
  assign rec_repair_1.error        = 1'b0;
  assign rec_repair_1.ready        = 1'b0;
  assign rec_repair_1.busy         = 1'b0;
  assign rec_repair_1.table_       = '0;
  assign rec_repair_1.seq          = '0;
  assign rec_repair_1.next_slot    = '0;
  assign rec_repair_1.boot_rewrite = 1'b0;
  assign rec_repair_1.rec_error    = 1'b0;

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
                       input int patch_line, input line_t patch_data);
    @(negedge clk);
    cmd.cmd_valid = 1'b1;
    cmd.cmd_bank  = BANK_W'(bank);
    cmd.cmd_lsect = LSECT_W'(lsect);
    cmd.cmd_mode  = mode;
    cmd.cmd_line  = LINE_W'(patch_line < 0 ? 0 : patch_line);
    cmd.cmd_data  = patch_data;
    #1ps;
    while (!cmd.cmd_ready) begin
      @(negedge clk);
      #1ps;
    end
    @(negedge clk);
    cmd.cmd_valid = 1'b0;
  endtask

  // Waits for done, checking busy and the hold of the sector on the way.
  task automatic wait_done(input string name, input int bank, input int lsect, output bit finished);
    int waited;
    bit hold_bad;
    waited   = 0;
    hold_bad = 1'b0;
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
      if (table_in[spare].state == SPARE_MAPPED && int'(table_in[spare].lsect) == lsect) begin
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

    check(u_flash.protocol_errors == 0, "macro protocol errors");
    if (errors == 0) $display("PASS cbr_repair_tb: %0d checks", checks);
    else $display("FAIL cbr_repair_tb: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
