// =============================================================================
// cbr_apb_regs_tb.sv : unit testbench of the APB4 register block
// =============================================================================

module cbr_apb_regs_tb;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned ENGINE_CYCLES = 6;
  localparam int unsigned RAW_CYCLES = 5;
  localparam int unsigned REC_CYCLES = 7;
  localparam int unsigned SCAN_CYCLES = 40;
  localparam int unsigned REPAIR_CYCLES = 30;

  logic clk = 1'b0;
  logic rst_n;

  always #1.176 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                psel;
  logic                                penable;
  logic [           11:0]              paddr;
  logic                                pwrite;
  logic [           31:0]              pwdata;
  logic [            3:0]              pstrb;
  logic [            2:0]              pprot;
  logic                                pready;
  logic [           31:0]              prdata;
  logic                                pslverr;
  cfg_t                                cfg;
  logic                                irq;
  logic [CAM_ENTRIES-1:0]              cam_act_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] cam_act_lsect;

  cbr_cam_if lk_0 ();
  cbr_cam_if lk_1 ();
  cbr_pe_if pe[NUM_BANKS] ();
  cbr_bank_if raw[NUM_BANKS] ();
  cbr_rec_if rec[NUM_BANKS] ();
  cbr_hostlog_if hostlog ();
  cbr_bist_if bist ();
  cbr_repair_if repair ();
  cbr_regbus_if bridge ();
  cbr_trim_reg_if trim ();
  cbr_disturb_if disturb[NUM_BANKS] ();

  cbr_apb_regs u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .paddr        (paddr),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .cfg          (cfg),
      .lk_0         (lk_0),
      .lk_1         (lk_1),
      .cam_act_valid(cam_act_valid),
      .cam_act_lsect(cam_act_lsect),
      .pe_0         (pe[0]),
      .pe_1         (pe[1]),
      .raw_0        (raw[0]),
      .raw_1        (raw[1]),
      .rec_0        (rec[0]),
      .rec_1        (rec[1]),
      .bist         (bist),
      .repair       (repair),
      .hostlog      (hostlog),
      .bridge       (bridge),
      .trim         (trim),
      .disturb_0    (disturb[0]),
      .disturb_1    (disturb[1]),
      .refresh_0    (disturb[0]),
      .refresh_1    (disturb[1]),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Stubs
  // ---------------------------------------------------------------------------
  // CAM: one mapped sector
  logic               cam_on;
  logic [ BANK_W-1:0] cam_bank;
  logic [LSECT_W-1:0] cam_lsect;
  logic [PSECT_W-1:0] cam_psect;

  assign lk_0.hit   = cam_on && lk_0.bank == cam_bank && lk_0.lsect == cam_lsect;
  assign lk_0.psect = lk_0.hit ? cam_psect : {1'b0, lk_0.lsect};
  assign lk_1.hit   = cam_on && lk_1.bank == cam_bank && lk_1.lsect == cam_lsect;
  assign lk_1.psect = lk_1.hit ? cam_psect : {1'b0, lk_1.lsect};

  // host ECC events
  logic               log_corr;
  logic [HADDR_W-1:0] log_corr_addr;
  logic               log_uncorr;
  logic [HADDR_W-1:0] log_uncorr_addr;
  logic [ SYND_W-1:0] log_uncorr_syndrome;
  logic [CORR_BITS_W-1:0] log_corr_bits;
  logic [ SYND_W-1:0] log_uncorr_s3;
  logic               log_settle;
  logic [HADDR_W-1:0] log_settle_addr;

  assign hostlog.corr_event      = log_corr;
  assign hostlog.corr_addr       = log_corr_addr;
  assign hostlog.uncorr_event    = log_uncorr;
  assign hostlog.uncorr_addr     = log_uncorr_addr;
  assign hostlog.uncorr_syndrome = log_uncorr_syndrome;
  assign hostlog.corr_bits       = log_corr_bits;
  assign hostlog.uncorr_s3       = log_uncorr_s3;
  assign hostlog.access          = '0;
  assign hostlog.settle_event    = log_settle;
  assign hostlog.settle_addr     = log_settle_addr;

  // stub controls and what the stubs saw
  logic         [NUM_BANKS-1:0] engine_hold_busy;
  logic         [NUM_BANKS-1:0] engine_hold_ready;
  pe_status_e                   engine_status      [NUM_BANKS];
  logic         [          7:0] engine_pulses      [NUM_BANKS];
  int                           engine_commands    [NUM_BANKS];
  pe_op_e                       seen_op            [NUM_BANKS];
  maddr_t                       seen_addr          [NUM_BANKS];
  line_t                        seen_data          [NUM_BANKS];
  line_t                        seen_data_hi       [NUM_BANKS];
  logic                         seen_lsect_valid   [NUM_BANKS];
  logic         [  LSECT_W-1:0] seen_lsect         [NUM_BANKS];

  int                           raw_requests       [NUM_BANKS];
  maddr_t                       seen_raw_addr      [NUM_BANKS];
  ref_t                         seen_raw_ref       [NUM_BANKS];
  vote_e                        seen_raw_votes     [NUM_BANKS];
  codeword_t                    raw_voted_value;
  line_t                        raw_data_value;
  bank_rsp_e                    raw_status_value;
  logic                         raw_single_value;
  logic                         raw_double_value;
  logic         [   SYND_W-1:0] raw_syndrome_value;

  logic         [NUM_BANKS-1:0] rec_ready_value;
  logic         [NUM_BANKS-1:0] rec_hold_busy;
  logic         [NUM_BANKS-1:0] rec_commit_value;
  logic         [NUM_BANKS-1:0] rec_error_flag;
  spare_table_t                 rec_table_value    [NUM_BANKS];
  logic         [    SEQ_W-1:0] rec_seq_value      [NUM_BANKS];
  logic         [     SLOT_W:0] rec_slot_value     [NUM_BANKS];
  logic         [NUM_BANKS-1:0] rec_rewrite_value;
  logic         [NUM_BANKS-1:0] rec_active_value;
  logic                         seen_store         [NUM_BANKS];
  int                           rec_commands       [NUM_BANKS];
  ecc_mode_e                    rec_use_value      [NUM_BANKS];
  ecc_mode_e                    rec_store_value    [NUM_BANKS];
  int                           mode_writes        [NUM_BANKS];
  spare_table_t                 seen_table         [NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_stub
    int engine_left;
    int raw_left;
    int rec_left;

    // program and erase engine
    assign pe[bank].cmd_ready = engine_left == 0 && !engine_hold_busy[bank] &&
        !engine_hold_ready[bank];
    assign pe[bank].busy = engine_left != 0 || engine_hold_busy[bank];
    assign pe[bank].status = engine_status[bank];
    assign pe[bank].pulses = engine_pulses[bank];

    always @(posedge clk) begin
      if (!rst_n) begin
        engine_left   <= 0;
        pe[bank].done <= 1'b0;
      end else begin
        pe[bank].done <= engine_left == 1;
        if (engine_left != 0) engine_left <= engine_left - 1;
        if (pe[bank].cmd_valid && pe[bank].cmd_ready) begin
          engine_left            <= ENGINE_CYCLES;
          engine_commands[bank]  <= engine_commands[bank] + 1;
          seen_op[bank]          <= pe[bank].cmd_op;
          seen_addr[bank]        <= pe[bank].cmd_addr;
          seen_data[bank]        <= pe[bank].cmd_data;
          seen_data_hi[bank]     <= pe[bank].cmd_data_hi;
          seen_lsect_valid[bank] <= pe[bank].cmd_lsect_valid;
          seen_lsect[bank]       <= pe[bank].cmd_lsect;
        end
      end
    end

    // raw read client of the bank
    assign raw[bank].req_ready = raw[bank].req_valid && raw_left == 0;
    assign raw[bank].rsp_raw = ~raw_voted_value;
    assign raw[bank].rsp_voted = raw_voted_value;
    assign raw[bank].rsp_data = raw_data_value;
    assign raw[bank].rsp_status = raw_status_value;
    assign raw[bank].rsp_single = raw_single_value;
    assign raw[bank].rsp_double = raw_double_value;
    assign raw[bank].rsp_syndrome = raw_syndrome_value;

    always @(posedge clk) begin
      if (!rst_n) begin
        raw_left            <= 0;
        raw[bank].rsp_valid <= 1'b0;
      end else begin
        raw[bank].rsp_valid <= raw_left == 1;
        if (raw_left != 0) raw_left <= raw_left - 1;
        if (raw[bank].req_valid && raw[bank].req_ready) begin
          raw_left             <= RAW_CYCLES;
          raw_requests[bank]   <= raw_requests[bank] + 1;
          seen_raw_addr[bank]  <= raw[bank].req_addr;
          seen_raw_ref[bank]   <= raw[bank].req_ref;
          seen_raw_votes[bank] <= raw[bank].req_votes;
        end
      end
    end

    // record store
    assign rec[bank].cmd_ready = rec_left == 0 && !rec_hold_busy[bank];
    assign rec[bank].ready = rec_ready_value[bank];
    assign rec[bank].busy = rec_left != 0 || rec_hold_busy[bank];
    assign rec[bank].table_ = rec_table_value[bank];
    assign rec[bank].seq = rec_seq_value[bank];
    assign rec[bank].next_slot = rec_slot_value[bank];
    assign rec[bank].boot_rewrite = rec_rewrite_value[bank];
    assign rec[bank].rec_error = rec_error_flag[bank];
    assign rec[bank].active = rec_active_value[bank];
    assign rec[bank].mode_use = rec_use_value[bank];
    assign rec[bank].mode_store = rec_store_value[bank];

    // REC_MODE.STORE kept as the store keeps it, set to USE by a reset
    always @(posedge clk) begin
      if (!rst_n) begin
        rec_store_value[bank] <= rec_use_value[bank];
      end else if (rec[bank].mode_wr_valid) begin
        rec_store_value[bank] <= rec[bank].mode_wr_data;
        mode_writes[bank]     <= mode_writes[bank] + 1;
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        rec_left            <= 0;
        rec[bank].done      <= 1'b0;
        rec[bank].committed <= 1'b0;
        rec[bank].error     <= 1'b0;
      end else begin
        rec[bank].done      <= rec_left == 1;
        rec[bank].committed <= rec_left == 1 && rec_commit_value[bank];
        rec[bank].error     <= rec_left == 1 && !rec_commit_value[bank];
        if (rec_left != 0) rec_left <= rec_left - 1;
        if (rec[bank].cmd_valid && rec[bank].cmd_ready) begin
          rec_left           <= REC_CYCLES;
          rec_commands[bank] <= rec_commands[bank] + 1;
          seen_table[bank]   <= rec[bank].cmd_table;
          seen_store[bank]   <= rec[bank].cmd_store;
        end
      end
    end
  end : g_stub

  // Trim unit: the table in use is loaded by trim_boot_load and then follows
  // the table writes. Band, state, sample and codes are set by the tests, and
  // a clamp in the cycle of its clear keeps the flag.
  trim_table_t [NUM_BANKS-1:0]             trim_table_value;
  logic        [NUM_BANKS-1:0]             trim_valid_value;
  logic        [NUM_BANKS-1:0]             trim_test_value;
  trim_table_t [NUM_BANKS-1:0]             trim_boot_table;
  logic        [NUM_BANKS-1:0]             trim_boot_valid;
  logic                                    trim_boot_load;
  logic        [NUM_BANKS-1:0][BAND_W-1:0] trim_band_value;
  logic        [NUM_BANKS-1:0]             trim_active_value;
  logic                                    trim_stale_value;
  logic                                    trim_seen_value;
  logic        [   TEMP_W-1:0]             trim_sample_value;
  eff_codes_t  [NUM_BANKS-1:0]             trim_codes_value;
  logic        [NUM_BANKS-1:0]             trim_clamp_value;
  logic        [NUM_BANKS-1:0]             trim_clamp_set;
  logic                                    trim_stale_pulse;
  logic                                    trim_clamp_pulse;
  int                                      trim_writes;
  logic        [   BANK_W-1:0]             seen_trim_bank;
  logic        [   BAND_W-1:0]             seen_trim_band;
  trim_entry_t                             seen_trim_entry;
  int                                      trim_clears;
  logic        [NUM_BANKS-1:0]             seen_trim_clear;

  assign trim.band        = trim_band_value;
  assign trim.table_valid = trim_valid_value;
  assign trim.table_test  = trim_test_value;
  assign trim.active      = trim_active_value;
  assign trim.clamp       = trim_clamp_value;
  assign trim.stale       = trim_stale_value;
  assign trim.seen        = trim_seen_value;
  assign trim.sample      = trim_sample_value;
  assign trim.codes       = trim_codes_value;
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_trim_table
    assign trim.table_[bank] = trim_valid_value[bank] ? trim_table_value[bank] : '0;
  end
  assign trim.stale_event = trim_stale_pulse;
  assign trim.clamp_event = trim_clamp_pulse;

  // table write of the master that holds the port
  logic              trim_wr_valid;
  logic [BANK_W-1:0] trim_wr_bank;
  logic [BAND_W-1:0] trim_wr_band;

  assign trim_wr_valid = |trim.table_write;
  assign trim_wr_bank  = trim.table_write[1] ? trim.table_bank[1] : trim.table_bank[0];
  assign trim_wr_band  = trim.table_write[1] ? trim.table_band[1] : trim.table_band[0];

  // TRIM_ENABLE after this edge as the trim unit merges it
  logic trim_enable_next;

  always_comb begin
    trim_enable_next = trim.enable;
    for (int master = 0; master < 2; master++) begin
      if (trim.enable_write[master] && trim.wstrb[master][0]) begin
        trim_enable_next = trim.wdata[master][0];
      end
    end
  end

  // The trim unit merges each code register write itself. Its view of the
  // selects and data must give the value the register takes at the edge,
  // and at most one register may be written in a cycle.
  ref_t [2:0] trim_code_seen;
  logic       trim_code_armed;
  int         trim_code_writes[2];

  always @(negedge clk) begin
    logic [2:0][1:0] selects;
    if (!rst_n) begin
      trim_code_armed = 1'b0;
    end else begin
      if (trim_code_armed) begin
        check(
            trim.nominal_ref === trim_code_seen[0] && trim.pv_offset === trim_code_seen[1] &&
                  trim.ev_offset === trim_code_seen[2],
            $sformatf(
            "trim unit saw codes %0d %0d %0d, registers hold %0d %0d %0d",
            trim_code_seen[0],
            trim_code_seen[1],
            trim_code_seen[2],
            trim.nominal_ref,
            trim.pv_offset,
            trim.ev_offset
            ));
      end
      selects = {trim.ev_offset_write, trim.pv_offset_write, trim.nominal_write};
      check($onehot0({selects, trim.enable_write, trim.table_write}) === 1'b1,
            "more than one trim register written in a cycle");
      trim_code_seen = {trim.ev_offset, trim.pv_offset, trim.nominal_ref};
      for (int code = 0; code < 3; code++) begin
        for (int master = 0; master < 2; master++) begin
          if (selects[code][master] && trim.wstrb[master][0]) begin
            trim_code_seen[code] = trim.wdata[master][REF_W-1:0];
          end
          if (selects[code][master]) trim_code_writes[master]++;
        end
      end
      trim_code_armed = 1'b1;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_trim_ok
    assign trim.table_ok[bank] = trim_table_ok(trim_table_value[bank]);
  end

  always @(posedge clk) begin
    if (!rst_n || trim_boot_load) begin
      trim_table_value <= trim_boot_table;
      trim_valid_value <= trim_boot_valid;
      trim_test_value  <= '0;
      trim_clamp_value <= '0;
    end else begin
      if (trim_wr_valid) begin
        if (!trim_valid_value[trim_wr_bank]) trim_table_value[trim_wr_bank] <= '0;
        trim_table_value[trim_wr_bank][trim_wr_band] <= trim.wr_entry[trim.table_write[1]];
        trim_valid_value[trim_wr_bank]               <= 1'b1;
        trim_test_value[trim_wr_bank]                <= 1'b1;
        trim_writes                                  <= trim_writes + 1;
        seen_trim_bank                               <= trim_wr_bank;
        seen_trim_band                               <= trim_wr_band;
        seen_trim_entry                              <= trim.wr_entry[trim.table_write[1]];
      end
      if (trim.clamp_clear != '0) begin
        trim_clears     <= trim_clears + 1;
        seen_trim_clear <= trim.clamp_clear;
      end
      trim_clamp_value <= (trim_clamp_value & ~trim.clamp_clear) | trim_clamp_set;
    end
  end

  // margin scan engine: runs scan_cycles_value cycles, or ends at an abort
  logic                             scan_running;
  int                               scan_left;
  int                               scan_cycles_value;
  logic                             scan_hold_ready;
  int                               scan_commands;
  int                               abort_pulses;
  logic            [    BANK_W-1:0] seen_scan_bank;
  logic            [   PSECT_W-1:0] seen_scan_sect;
  logic                             seen_scan_phys;
  vote_e                            seen_scan_votes;
  scan_status_e                     scan_status_value;
  logic                             scan_weak_value;
  logic            [SCAN_EDGES-1:0] edge_found_value;
  logic            [SCAN_EDGES-1:0] edge_at_nominal_value;
  edge_t           [SCAN_EDGES-1:0] edge_position_value;
  margin_t         [SCAN_EDGES-1:0] edge_margin_value;
  fail_count_t                      nominal_fp_value;
  fail_count_t                      nominal_fe_value;
  int                               scan_log_count_value;
  scan_log_entry_t                  scan_log_value        [SCAN_LOG];
  scan_log_entry_t                  scan_log_memory       [SCAN_LOG];

  assign bist.cmd_ready = !scan_running && !scan_hold_ready;
  assign bist.busy      = scan_running;

  task automatic scan_finish(input scan_status_e status, input logic weak_sector);
    scan_running     <= 1'b0;
    bist.done        <= 1'b1;
    bist.status      <= status;
    bist.weak_sector <= weak_sector;
    if (status != SCAN_ABORTED) begin
      bist.edge_found      <= edge_found_value;
      bist.edge_at_nominal <= edge_at_nominal_value;
      bist.edge_position   <= edge_position_value;
      bist.edge_margin     <= edge_margin_value;
      bist.nominal_fp      <= nominal_fp_value;
      bist.nominal_fe      <= nominal_fe_value;
      bist.log_count       <= 7'(scan_log_count_value);
      for (int entry = 0; entry < scan_log_count_value; entry++) begin
        scan_log_memory[entry] <= scan_log_value[entry];
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_running         <= 1'b0;
      scan_left            <= 0;
      bist.done            <= 1'b0;
      bist.status          <= SCAN_OK;
      bist.weak_sector     <= 1'b0;
      bist.psect           <= '0;
      bist.lsect           <= '0;
      bist.lsect_valid     <= 1'b0;
      bist.edge_found      <= '0;
      bist.edge_at_nominal <= '0;
      bist.edge_position   <= '0;
      bist.edge_margin     <= '0;
      bist.nominal_fp      <= '0;
      bist.nominal_fe      <= '0;
      bist.log_count       <= '0;
    end else begin
      bist.done <= 1'b0;
      if (bist.abort) abort_pulses <= abort_pulses + 1;
      if (bist.cmd_valid && bist.cmd_ready) begin
        scan_running     <= 1'b1;
        scan_left        <= scan_cycles_value;
        scan_commands    <= scan_commands + 1;
        seen_scan_bank   <= bist.cmd_bank;
        seen_scan_sect   <= bist.cmd_sect;
        seen_scan_phys   <= bist.cmd_phys;
        seen_scan_votes  <= bist.cmd_votes;
        bist.psect       <= bist.cmd_phys ? bist.cmd_sect : bist.cmd_sect ^ 9'h0FF;
        bist.lsect       <= bist.cmd_sect[LSECT_W-1:0];
        bist.lsect_valid <= !bist.cmd_phys;
        bist.status      <= SCAN_OK;
        bist.weak_sector <= 1'b0;
        bist.log_count   <= '0;
        // unwritten entries are unknown, so a read that is not masked shows up
        for (int entry = 0; entry < SCAN_LOG; entry++) scan_log_memory[entry] <= 'x;
      end else if (scan_running) begin
        if (bist.abort) begin
          scan_finish(SCAN_ABORTED, 1'b0);
        end else if (scan_left == 1) begin
          scan_finish(scan_status_value, scan_weak_value);
        end else begin
          scan_left <= scan_left - 1;
        end
      end
    end
  end

  // step log read port, one cycle of latency
  always @(posedge clk) begin
    bist.log_entry <= scan_log_memory[bist.log_index];
  end

  // repair engine: runs repair_cycles_value cycles, longer while repair_hold_busy
  // is set, and holds the sector from the cycle after it takes a command
  logic                         repair_running;
  int                           repair_left;
  int                           repair_cycles_value;
  logic                         repair_hold_ready;
  logic                         repair_hold_busy;
  int                           repair_commands;
  repair_status_e               repair_status_value;
  logic           [SPARE_W-1:0] repair_spare_value;
  logic           [  SPARE_W:0] repair_retired_value;
  logic           [ LINE_W-1:0] repair_fail_line_value;
  logic           [ BANK_W-1:0] seen_repair_bank;
  logic           [LSECT_W-1:0] seen_repair_lsect;
  repair_mode_e                 seen_repair_mode;
  logic           [ LINE_W-1:0] seen_repair_line;
  line_t                        seen_repair_data;
  line_t                        seen_repair_data_hi;
  logic                         seen_repair_pe_busy;
  logic                         seen_repair_queued;
  logic           [PSECT_W-1:0] seen_repair_psect;
  logic           [ BANK_W-1:0] repair_bank_order      [$];
  logic           [PSECT_W-1:0] repair_source_value;
  logic           [LSECT_W-1:0] repair_resolved;

  // The engine resolves a queued main sector p to L = p and a queued spare j
  // to 200 + j, and reports L, or 0 for a dropped queue entry, at the end.
  function automatic logic [LSECT_W-1:0] resolve_lsect(input logic [PSECT_W-1:0] psect);
    return psect < PSECT_W'(PSECT_SPARE_BASE) ? psect[LSECT_W-1:0] :
        LSECT_W'(200 + int'(psect) - PSECT_SPARE_BASE);
  endfunction

  assign repair.cmd_ready = !repair_running && !repair_hold_ready;
  assign repair.busy      = repair_running;

  always @(posedge clk) begin
    if (!rst_n) begin
      repair_running       <= 1'b0;
      repair_left          <= 0;
      repair.done          <= 1'b0;
      repair.status        <= REPAIR_OK;
      repair.spare         <= '0;
      repair.retired       <= '0;
      repair.fail_line     <= '0;
      repair.hold          <= '0;
      repair.hold_lsect    <= '0;
      repair.result_lsect  <= '0;
      repair.result_source <= '0;
      repair_resolved      <= '0;
      seen_repair_queued   <= 1'b0;
    end else begin
      repair.done <= 1'b0;
      if (repair.cmd_valid && repair.cmd_ready) begin
        repair_running      <= 1'b1;
        repair_left         <= repair_cycles_value;
        repair_commands     <= repair_commands + 1;
        seen_repair_bank    <= repair.cmd_bank;
        seen_repair_lsect   <= repair.cmd_lsect;
        seen_repair_mode    <= repair.cmd_mode;
        seen_repair_line    <= repair.cmd_line;
        seen_repair_data    <= repair.cmd_data;
        seen_repair_data_hi <= repair.cmd_data_hi;
        seen_repair_pe_busy <= pe[0].busy || pe[1].busy;
        seen_repair_queued  <= repair.cmd_queued;
        seen_repair_psect   <= repair.cmd_psect;
        repair_bank_order.push_back(repair.cmd_bank);
        repair.hold <= '0;
        repair.hold[repair.cmd_bank] <= 1'b1;
        repair.hold_lsect <= repair.cmd_queued ? resolve_lsect(repair.cmd_psect) : repair.cmd_lsect;
        repair_resolved <= repair.cmd_queued ? resolve_lsect(repair.cmd_psect) : repair.cmd_lsect;
        // the results of the last command stay until the next one ends
      end else if (repair_running) begin
        if (repair_left > 1) begin
          repair_left <= repair_left - 1;
        end else if (!repair_hold_busy) begin
          repair_running <= 1'b0;
          repair.done <= 1'b1;
          repair.status <= repair_status_value;
          repair.spare <= repair_spare_value;
          repair.retired <= repair_retired_value;
          repair.fail_line <= repair_fail_line_value;
          repair.hold <= '0;
          repair.result_lsect <= (seen_repair_queued && repair_status_value == REPAIR_DROPPED) ?
              '0 : repair_resolved;
          repair.result_source <= repair_source_value;
        end
      end
    end
  end

  // Read-disturb counters: a counter read answers disturb_latency cycles
  // after its request with counter_word, and a new request cancels the old
  // one. The queue is set by the tests. As in the counter unit, a take pops
  // the head in the next cycle, and head_ok is low until then.
  int                                                   disturb_latency;
  logic [NUM_BANKS-1:0][REFRESH_QUEUE-1:0]              queue_valid_value;
  logic [NUM_BANKS-1:0][REFRESH_QUEUE-1:0][PSECT_W-1:0] queue_psect_value;
  logic [NUM_BANKS-1:0]                                 head_ok_value;
  int                                                   disturb_requests  [NUM_BANKS];
  int                                                   disturb_takes     [NUM_BANKS];
  logic [  PSECT_W-1:0]                                 seen_take_psect   [NUM_BANKS];

  function automatic disturb_word_t counter_word(input int bank, input logic [PSECT_W-1:0] psect);
    disturb_word_t word;
    if (psect >= PSECT_W'(DISTURB_SECTORS)) return '0;
    word.pending = psect[0] ^ 1'(bank);
    word.count   = DISTURB_COUNT_W'(32'h2345_6789 * (int'(psect) + 1) + 32'(bank) * 977);
    return word;
  endfunction

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_disturb
    int                 read_left;
    logic [PSECT_W-1:0] read_sect;
    logic               take_pending;

    assign disturb[bank].queue_valid = queue_valid_value[bank];
    assign disturb[bank].queue_psect = queue_psect_value[bank];
    assign disturb[bank].head_ok     = head_ok_value[bank] && !take_pending;
    assign disturb[bank].cleared     = 1'b1;

    always @(posedge clk) begin
      if (!rst_n) begin
        read_left                <= 0;
        read_sect                <= '0;
        take_pending             <= 1'b0;
        disturb[bank].read_valid <= 1'b0;
        disturb[bank].read_word  <= '0;
      end else begin
        disturb[bank].read_valid <= 1'b0;
        if (disturb[bank].read_req) begin
          read_left              <= disturb_latency - 1;
          read_sect              <= disturb[bank].read_psect;
          disturb_requests[bank] <= disturb_requests[bank] + 1;
        end else if (read_left > 1) begin
          read_left <= read_left - 1;
        end else if (read_left == 1) begin
          read_left                <= 0;
          disturb[bank].read_valid <= 1'b1;
          disturb[bank].read_word  <= counter_word(bank, read_sect);
        end
        take_pending <= disturb[bank].take;
        if (disturb[bank].take) begin
          disturb_takes[bank]   <= disturb_takes[bank] + 1;
          seen_take_psect[bank] <= queue_psect_value[bank][0];
        end
        if (take_pending) begin
          queue_valid_value[bank] <= queue_valid_value[bank] >> 1;
          for (int entry = 0; entry < REFRESH_QUEUE - 1; entry++) begin
            queue_psect_value[bank][entry] <= queue_psect_value[bank][entry+1];
          end
          queue_psect_value[bank][REFRESH_QUEUE-1] <= '0;
        end
      end
    end
  end : g_disturb

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  int   errors = 0;
  int   checks = 0;
  logic patrol_built;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    @(posedge clk);
    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    @(posedge clk);
    check(pready === 1'b0 && pslverr === 1'b0, $sformatf(
          "pready or pslverr high in the first access cycle at 0x%03h", addr));
    @(posedge clk);
    check(pready === 1'b1, $sformatf("pready low in the second access cycle at 0x%03h", addr));
    rdata = prdata;
    error = pslverr;
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error = 1'b0, input logic [3:0] strb = 4'hf);
    logic [31:0] unused_data;
    logic        error;
    apb_access(1'b1, addr, data, strb, unused_data, error);
    check(error === expect_error, $sformatf(
          "write 0x%03h = 0x%08h: pslverr %b, expected %b", addr, data, error, expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_error = 1'b0);
    logic error;
    apb_access(1'b0, addr, '0, 4'h0, data, error);
    check(error === expect_error, $sformatf(
          "read 0x%03h: pslverr %b, expected %b", addr, error, expect_error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    check((data & mask) === (expected & mask), $sformatf(
          "read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
  endtask

  // ends just after an edge, so stub controls set next never race the clock
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
    #0.1;
  endtask

  task automatic test_on();
    write_reg(TEST_CTRL_OFFSET, TEST_KEY);
  endtask

  task automatic test_off();
    write_reg(TEST_CTRL_OFFSET, 32'h0);
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] pe_address(input logic phys, input int sect, input int line);
    return (32'(phys) << PE_ADDR_PHYS_LSB) | (32'(sect) << PE_ADDR_SECT_LSB) |
        (32'(line) << PE_ADDR_LINE_LSB);
  endfunction

  function automatic int find_reg(input logic [11:0] addr);
    for (int index = 0; index < REG_COUNT; index++) begin
      if (REG_ADDR[index] == addr) return index;
    end
    return -1;
  endfunction

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    #0.1;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] data;
    // test-mode registers first refuse, then show their reset values
    for (int pass = 0; pass < 2; pass++) begin
      for (int index = 0; index < REG_COUNT; index++) begin
        if (!patrol_built && is_patrol_reg(REG_ADDR[index])) continue;
        if (REG_TEST_MODE[index] && pass == 0) begin
          read_reg(REG_ADDR[index], data, 1'b1);
          check(data === '0, $sformatf("%s read data on a refused read", REG_NAME[index]));
        end else if (REG_TEST_MODE[index] == (pass == 1)) begin
          read_reg(REG_ADDR[index], data);
          check((data & REG_RESET_MASK[index]) === (REG_RESET[index] & REG_RESET_MASK[index]),
                $sformatf(
                "%s reset 0x%08h, expected 0x%08h", REG_NAME[index], data, REG_RESET[index]));
        end
      end
      if (pass == 0) test_on();
    end
    test_off();
    check(cfg === CFG_RESET, "cfg port differs from the reset configuration");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] kept_off;
    test_on();
    for (int index = 0; index < REG_COUNT; index++) begin
      if (!patrol_built && is_patrol_reg(REG_ADDR[index])) continue;
      if (REG_RW_MASK[index] != 0) begin
        value    = $urandom & ~REG_START_MASK[index];
        kept_off = '0;
        // PATROL_CTRL refuses a VOTES value of 3, and ENABLE would send patrol
        // scans to the engine model
        if (REG_ADDR[index] == PATROL_CTRL_OFFSET) begin
          value    = (value & ~PATROL_CTRL_VOTES_MASK) | (32'd1 << PATROL_CTRL_VOTES_LSB);
          kept_off = PATROL_CTRL_ENABLE_MASK;
        end
        // bit 8 set and bit 9 clear keep the value and its inverse at 256 or more
        if (REG_ADDR[index] == TRIM_DWELL_OFFSET || REG_ADDR[index] == TRIM_STALE_OFFSET) begin
          value = (value | 32'h100) & ~32'h200;
        end
        write_reg(REG_ADDR[index], value & ~kept_off);
        expect_reg(REG_ADDR[index], value & ~kept_off, REG_RW_MASK[index]);
        write_reg(REG_ADDR[index], ~value & ~REG_START_MASK[index] & ~kept_off);
        expect_reg(REG_ADDR[index], ~value & ~kept_off, REG_RW_MASK[index]);
      end
    end

    // configuration output follows the registers
    write_reg(CFG_RD_WAIT_OFFSET, 32'd7);
    write_reg(CFG_PROG_PULSE_OFFSET, 32'h000A_BCDE);
    write_reg(CFG_ERASE_MAX_PULSES_OFFSET, 32'hFFFF_FF21);
    wait_cycles(1);
    check(cfg.rd_wait == 5'd7, "cfg.rd_wait not written");
    check(cfg.prog_pulse == 20'hABCDE, "cfg.prog_pulse not written");
    check(cfg.erase_max_pulses == 8'h21, "cfg.erase_max_pulses not written");
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    write_reg(DISTURB_THRESHOLD_OFFSET, cbr_regs_pkg::DISTURB_THRESHOLD_RESET);
    test_off();
  endtask

  task automatic test_strobes();
    logic [11:0] addr;
    addr = pe_reg(PE_DATA_OFFSET, 1);
    write_reg(addr, 32'h0000_0000);
    write_reg(addr, 32'hA1B2_C3D4, 1'b0, 4'b0101);
    expect_reg(addr, 32'h00B2_00D4);
    write_reg(addr, 32'hFFFF_FFFF, 1'b0, 4'b0000);
    expect_reg(addr, 32'h00B2_00D4);
    write_reg(addr, 32'h5566_7788, 1'b0, 4'b1000);
    expect_reg(addr, 32'h55B2_00D4);

    // start bit only counts with its byte strobe
    write_reg(pe_reg(PE_ADDR_OFFSET, 1), pe_address(0, 3, 4));
    write_reg(pe_reg(PE_CTRL_OFFSET, 1), 32'h0000_0100, 1'b0, 4'b0001);
    wait_cycles(4);
    check(engine_commands[1] == 0, "start without its byte strobe issued a command");

    // key needs every strobe
    write_reg(TEST_CTRL_OFFSET, TEST_KEY, 1'b0, 4'b0111);
    expect_reg(STATUS_OFFSET, 32'h0, STATUS_TEST_MODE_MASK);
    test_on();
    expect_reg(STATUS_OFFSET, STATUS_TEST_MODE_MASK, STATUS_TEST_MODE_MASK);
    write_reg(TEST_CTRL_OFFSET, 32'h0, 1'b0, 4'b0000);
    expect_reg(STATUS_OFFSET, STATUS_TEST_MODE_MASK, STATUS_TEST_MODE_MASK);
    test_off();
    expect_reg(STATUS_OFFSET, 32'h0, STATUS_TEST_MODE_MASK);
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [31:0] kept;
    int index;
    // every unmapped word refuses reads and writes
    test_on();
    for (int word = 0; word < 1024; word++) begin
      if (!patrol_built && is_patrol_reg(12'(word * 4))) continue;
      index = find_reg(12'(word * 4));
      if (index < 0) begin
        read_reg(12'(word * 4), data, 1'b1);
        if (word % 7 == 0) write_reg(12'(word * 4), $urandom, 1'b1);
      end else if (REG_READ_ONLY[index]) begin
        read_reg(12'(word * 4), data);
        write_reg(12'(word * 4), ~data, 1'b1);
      end
    end
    // byte offsets are ignored
    expect_reg(ID_OFFSET + 12'd3, ID_RESET);
    test_off();

    // a refused write changes nothing
    write_reg(CFG_NOMINAL_REF_OFFSET, 32'd100);
    write_reg(ID_OFFSET, 32'd0, 1'b1);
    expect_reg(ID_OFFSET, ID_RESET);
    expect_reg(CFG_NOMINAL_REF_OFFSET, 32'd100);
    write_reg(CFG_NOMINAL_REF_OFFSET, 32'd128);

    // test-mode registers are refused while test mode is off
    test_on();
    read_reg(rec_reg(REC_TABLE_OFFSET, 0), kept);
    test_off();
    write_reg(RAW_ADDR_OFFSET, 32'h1, 1'b1);
    read_reg(RAW_STATUS_OFFSET, data, 1'b1);
    write_reg(rec_reg(REC_TABLE_OFFSET, 0), 32'h155, 1'b1);
    write_reg(rec_reg(REC_CTRL_OFFSET, 1), 32'h1, 1'b1);
    read_reg(rec_reg(REC_STATUS_OFFSET, 1), data, 1'b1);
    test_on();
    expect_reg(rec_reg(REC_TABLE_OFFSET, 0), kept);
    test_off();
    check(rec_commands[1] == 0, "record write issued outside test mode");
  endtask

  task automatic test_lock();
    logic [31:0] data;
    test_on();
    write_reg(TEST_LOCK_OFFSET, 32'h0);
    expect_reg(STATUS_OFFSET, STATUS_TEST_MODE_MASK, STATUS_TEST_MODE_MASK | STATUS_TEST_LOCK_MASK);
    write_reg(TEST_LOCK_OFFSET, 32'h1);
    expect_reg(STATUS_OFFSET, STATUS_TEST_LOCK_MASK, STATUS_TEST_MODE_MASK | STATUS_TEST_LOCK_MASK);
    expect_reg(TEST_LOCK_OFFSET, 32'h1);
    write_reg(TEST_CTRL_OFFSET, TEST_KEY, 1'b1);
    expect_reg(TEST_CTRL_OFFSET, 32'h0);
    write_reg(TEST_CTRL_OFFSET, 32'h1234);
    write_reg(TEST_LOCK_OFFSET, 32'h0);
    expect_reg(TEST_LOCK_OFFSET, 32'h1);
    read_reg(RAW_DATA_OFFSET, data, 1'b1);
    write_reg(rec_reg(REC_TABLE_OFFSET, 1), 32'h1, 1'b1);

    // physical commands need test mode
    write_reg(pe_reg(PE_ADDR_OFFSET, 0), pe_address(1, 264, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 0), 32'h100, 1'b1);
    wait_cycles(4);
    check(engine_commands[0] == 0, "physical command issued while locked");

    // only a system reset clears the lock, and the first access after it is taken
    reset_dut(3);
    write_reg(TEST_CTRL_OFFSET, TEST_KEY);
    expect_reg(STATUS_OFFSET, STATUS_TEST_MODE_MASK, STATUS_TEST_MODE_MASK | STATUS_TEST_LOCK_MASK);
    test_off();
  endtask

  task automatic wait_pe_done(input int bank);
    logic [31:0] data;
    for (int poll = 0; poll < 50; poll++) begin
      read_reg(pe_reg(PE_STATUS_OFFSET, bank), data);
      if (data & PE_STATUS_DONE_MASK) return;
    end
    check(1'b0, $sformatf("bank %0d command never ended", bank));
  endtask

  task automatic test_pe_commands();
    int           count_before;
    logic  [31:0] status;
    line_t        data;

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      // logical program through a CAM hit
      data = {$urandom, $urandom, $urandom, $urandom};
      for (int word = 0; word < PE_DATA_COUNT; word++) begin
        write_reg(pe_reg(PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32]);
      end
      cam_on    = 1'b1;
      cam_bank  = BANK_W'(bank);
      cam_lsect = 8'd77;
      cam_psect = 9'(PSECT_SPARE_BASE + 5);
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(0, 77, 300));
      count_before = engine_commands[bank];
      engine_status[bank] = PE_OK;
      engine_pulses[bank] = 8'd3;
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100 | PE_CTRL_OP_PROGRAM);
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100, 1'b1);
      expect_reg(pe_reg(PE_STATUS_OFFSET, bank), PE_STATUS_BUSY_MASK, PE_STATUS_BUSY_MASK);
      wait_pe_done(bank);
      check(engine_commands[bank] == count_before + 1, "logical program not issued once");
      check(seen_op[bank] == PE_PROG, "program issued with the wrong operation");
      check(seen_addr[bank].psect == 9'(PSECT_SPARE_BASE + 5), "CAM hit not translated");
      check(seen_addr[bank].line == 9'd300, "line not passed");
      check(seen_data[bank] == data, "program data not passed");
      check(seen_lsect_valid[bank] && seen_lsect[bank] == 8'd77, "logical sector not passed");
      expect_reg(pe_reg(PE_STATUS_OFFSET, bank),
                 PE_STATUS_DONE_MASK | (32'(PE_OK) << PE_STATUS_STATUS_LSB) |
                     (32'd3 << PE_STATUS_PULSES_LSB),
                 PE_STATUS_BUSY_MASK | PE_STATUS_DONE_MASK | PE_STATUS_STATUS_MASK |
                     PE_STATUS_PULSES_MASK);

      // logical erase through a CAM miss ends exhausted and leaves a candidate
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(0, 12, 9));
      engine_status[bank] = PE_EXHAUSTED;
      engine_pulses[bank] = 8'd16;
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100 | PE_CTRL_OP_ERASE);
      wait_pe_done(bank);
      check(seen_op[bank] == PE_ERASE, "erase issued with the wrong operation");
      check(seen_addr[bank].psect == 9'd12, "CAM miss not passed as the main sector");
      expect_reg(pe_reg(PE_CAND_OFFSET, bank), PE_CAND_VALID_MASK | 32'd12);
      expect_reg(pe_reg(PE_STATUS_OFFSET, bank), 32'(PE_EXHAUSTED) << PE_STATUS_STATUS_LSB,
                 PE_STATUS_STATUS_MASK);
      write_reg(pe_reg(PE_CAND_OFFSET, bank), 32'h7FFF_FFFF);
      expect_reg(pe_reg(PE_CAND_OFFSET, bank), PE_CAND_VALID_MASK, PE_CAND_VALID_MASK);
      write_reg(pe_reg(PE_CAND_OFFSET, bank), PE_CAND_VALID_MASK);
      expect_reg(pe_reg(PE_CAND_OFFSET, bank), 32'h0, PE_CAND_VALID_MASK);

      // refusals: engine busy, bank not ready, sector out of range, physical outside test mode
      count_before = engine_commands[bank];
      engine_hold_busy[bank] = 1'b1;
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100, 1'b1);
      engine_hold_busy[bank] = 1'b0;
      rec_ready_value[bank]  = 1'b0;
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100, 1'b1);
      rec_ready_value[bank] = 1'b1;
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(0, 256, 0));
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100, 1'b1);
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(1, 260, 0));
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100, 1'b1);
      test_on();
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(1, 266, 0));
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100, 1'b1);
      wait_cycles(4);
      check(engine_commands[bank] == count_before, "refused start issued a command");

      // physical program of the information block in test mode, exhausted leaves no candidate
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(1, 265, 511));
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), 32'h100 | PE_CTRL_OP_PROGRAM);
      wait_pe_done(bank);
      test_off();
      check(seen_addr[bank].psect == 9'd265 && seen_addr[bank].line == 9'd511,
            "physical address not passed");
      check(!seen_lsect_valid[bank], "physical command marked logical");
      expect_reg(pe_reg(PE_CAND_OFFSET, bank), 32'h0, PE_CAND_VALID_MASK);
      cam_on = 1'b0;
    end

    // done and error interrupts
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_PE_DONE_MASK | IRQ_RAW_PE_ERROR_MASK,
               IRQ_RAW_PE_DONE_MASK | IRQ_RAW_PE_ERROR_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
    expect_reg(IRQ_RAW_OFFSET, 32'h0);
    engine_status[0] = PE_OK;
    engine_status[1] = PE_OK;
  endtask

  task automatic test_raw_read();
    logic [31:0] data;
    logic [RAW_DATA_COUNT*32-1:0] padded;
    int count_before;
    test_on();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      raw_voted_value = {$urandom, $urandom, $urandom, $urandom, $urandom};
      raw_data_value = {$urandom, $urandom, $urandom, $urandom};
      raw_status_value = RSP_SETTLE_TIMEOUT;
      raw_single_value = 1'b1;
      raw_double_value = 1'b0;
      raw_syndrome_value = 9'(bank + 300);
      count_before = raw_requests[bank];
      write_reg(RAW_ADDR_OFFSET,
                (32'(bank) << RAW_ADDR_BANK_LSB) | (32'd264 << RAW_ADDR_SECT_LSB) | 32'd37);
      write_reg(RAW_CTRL_OFFSET, (32'd3 << RAW_CTRL_VOTES_LSB) | RAW_CTRL_START_MASK | 32'd90,
                1'b1);
      write_reg(RAW_CTRL_OFFSET,
                (32'(RAW_CTRL_VOTES_FIVE) << RAW_CTRL_VOTES_LSB) | RAW_CTRL_START_MASK | 32'd90);
      write_reg(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK, 1'b1);
      do read_reg(RAW_STATUS_OFFSET, data); while (!(data & RAW_STATUS_DONE_MASK));
      check(raw_requests[bank] == count_before + 1, "raw read not issued once");
      check(seen_raw_addr[bank] == maddr_t'{psect: 9'd264, line: 9'd37},
            "raw address not passed");
      check(seen_raw_ref[bank] == 8'd90 && seen_raw_votes[bank] == VOTE_5,
            "raw reference or votes not passed");
      check(
          data === (RAW_STATUS_DONE_MASK | RAW_STATUS_SINGLE_MASK |
                      (32'(RSP_SETTLE_TIMEOUT) << RAW_STATUS_STATUS_LSB) |
                      (32'(bank + 300) << RAW_STATUS_SYNDROME_LSB)),
          $sformatf("raw status 0x%08h", data));
      padded = (RAW_DATA_COUNT * 32)'(raw_voted_value);
      for (int word = 0; word < RAW_DATA_COUNT; word++) begin
        expect_reg(RAW_DATA_OFFSET + 12'(4 * word), padded[32*word+:32]);
      end
      for (int word = 0; word < RAW_CORR_COUNT; word++) begin
        expect_reg(RAW_CORR_OFFSET + 12'(4 * word), raw_data_value[32*word+:32]);
      end
    end
    // sector above the information block
    write_reg(RAW_ADDR_OFFSET, 32'd266 << RAW_ADDR_SECT_LSB);
    write_reg(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK, 1'b1);
    test_off();
  endtask

  task automatic test_record_write();
    logic [31:0] data;
    spare_table_t table_value;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      // view of the store
      for (int spare = 0; spare < SPARES; spare++) begin
        rec_table_value[bank][spare] = '{
            state: spare_state_e'(spare % 3),
            lsect: 8'(spare * 29 + bank)
        };
      end
      rec_seq_value[bank] = 12'(bank * 1000 + 77);
      rec_slot_value[bank] = 7'(bank + 40);
      rec_rewrite_value[bank] = 1'(bank);
      expect_reg(rec_reg(REC_STATE_OFFSET, bank),
                 (32'(bank * 1000 + 77) << REC_STATE_SEQ_LSB) |
                     (32'(bank + 40) << REC_STATE_NEXT_SLOT_LSB) |
                     (32'(bank) << REC_STATE_BOOT_REWRITE_LSB) | REC_STATE_READY_MASK);
      for (int spare = 0; spare < SPARES; spare++) begin
        expect_reg(rec_reg(REC_SPARE_OFFSET, bank) + 12'(4 * spare),
                   (32'(spare % 3) << REC_SPARE_STATE_LSB) | (32'(spare * 29 + bank) & 32'hFF));
      end

      // write command
      test_on();
      do begin
        for (int spare = 0; spare < SPARES; spare++) begin
          table_value[spare] = '{state: spare_state_e'($urandom % 3), lsect: 8'($urandom)};
        end
      end while (!table_acceptable(
          table_value
      ));
      write_table(bank, table_value);
      rec_hold_busy[bank] = 1'b1;
      write_reg(rec_reg(REC_CTRL_OFFSET, bank), 32'h1, 1'b1);
      rec_hold_busy[bank]   = 1'b0;
      rec_ready_value[bank] = 1'b0;
      write_reg(rec_reg(REC_CTRL_OFFSET, bank), 32'h1, 1'b1);
      rec_ready_value[bank] = 1'b1;
      check(rec_commands[bank] == 0, "refused record write issued");

      rec_commit_value[bank] = 1'b1;
      write_reg(rec_reg(REC_CTRL_OFFSET, bank), 32'h1);
      write_reg(rec_reg(REC_TABLE_OFFSET, bank), 32'h0, 1'b1);
      write_reg(rec_reg(REC_CTRL_OFFSET, bank), 32'h1, 1'b1);
      do read_reg(rec_reg(REC_STATUS_OFFSET, bank), data); while (!(data & REC_STATUS_DONE_MASK));
      check(data === (REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK), $sformatf(
            "record status 0x%08h", data));
      check(rec_commands[bank] == 1 && seen_table[bank] == table_value, "record table not passed");
      expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_DONE_MASK,
                 IRQ_RAW_RECORD_DONE_MASK | IRQ_RAW_RECORD_ERROR_MASK);

      rec_commit_value[bank] = 1'b0;
      write_reg(rec_reg(REC_CTRL_OFFSET, bank), 32'h1);
      do read_reg(rec_reg(REC_STATUS_OFFSET, bank), data); while (!(data & REC_STATUS_DONE_MASK));
      check(data === (REC_STATUS_DONE_MASK | REC_STATUS_ERROR_MASK), $sformatf(
            "record status 0x%08h", data));
      expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_ERROR_MASK, IRQ_RAW_RECORD_ERROR_MASK);
      test_off();
      write_reg(IRQ_RAW_OFFSET, '1);

      // record error flag rising
      rec_error_flag[bank] = 1'b1;
      wait_cycles(2);
      expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_ERROR_MASK);
      write_reg(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_ERROR_MASK);
      expect_reg(IRQ_RAW_OFFSET, 32'h0);
      expect_reg(rec_reg(REC_STATE_OFFSET, bank), REC_STATE_REC_ERROR_MASK,
                 REC_STATE_REC_ERROR_MASK);
      rec_error_flag[bank] = 1'b0;
    end
  endtask

  // REC_MODE: read at any time, STORE written only in test mode while the
  // bank is ready, USE never written
  task automatic test_rec_mode();
    logic [31:0] use_bit;
    logic [31:0] store_bit;
    int          writes;
    int          other_writes;
    rec_use_value[1]   = MODE_BCH;
    rec_store_value[1] = MODE_BCH;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      use_bit   = (bank == 1) ? 32'h100 : 32'h0;
      store_bit = (bank == 1) ? 32'h1 : 32'h0;
      writes       = mode_writes[bank];
      other_writes = mode_writes[1-bank];
      test_off();
      expect_reg(rec_reg(REC_MODE_OFFSET, bank), use_bit | store_bit);
      write_reg(rec_reg(REC_MODE_OFFSET, bank), ~store_bit, 1'b1);
      expect_reg(rec_reg(REC_MODE_OFFSET, bank), use_bit | store_bit);

      test_on();
      write_reg(rec_reg(REC_MODE_OFFSET, bank), store_bit ^ 32'h1);
      expect_reg(rec_reg(REC_MODE_OFFSET, bank), use_bit | (store_bit ^ 32'h1));
      check(mode_writes[bank] == writes + 1, "REC_MODE write not passed to the store once");
      check(rec_store_value[bank] == ecc_mode_e'(!store_bit[0]), "REC_MODE.STORE data");

      // USE is read only and a write without byte 0 changes nothing
      write_reg(rec_reg(REC_MODE_OFFSET, bank), (store_bit ^ 32'h1) | (use_bit ^ 32'h100));
      write_reg(rec_reg(REC_MODE_OFFSET, bank), store_bit, 1'b0, 4'b1110);
      expect_reg(rec_reg(REC_MODE_OFFSET, bank), use_bit | (store_bit ^ 32'h1));

      // refused while the bank is not ready, taken while the store is busy
      rec_ready_value[bank] = 1'b0;
      write_reg(rec_reg(REC_MODE_OFFSET, bank), store_bit, 1'b1);
      rec_ready_value[bank] = 1'b1;
      expect_reg(rec_reg(REC_MODE_OFFSET, bank), use_bit | (store_bit ^ 32'h1));
      rec_hold_busy[bank] = 1'b1;
      write_reg(rec_reg(REC_MODE_OFFSET, bank), store_bit);
      rec_hold_busy[bank] = 1'b0;
      expect_reg(rec_reg(REC_MODE_OFFSET, bank), use_bit | store_bit);
      check(mode_writes[bank] == writes + 3, "REC_MODE writes passed to the store");
      check(mode_writes[1-bank] == other_writes, "REC_MODE write reached the other bank");
      test_off();
    end
    rec_use_value[1]   = MODE_SECDED;
    rec_store_value[1] = MODE_SECDED;
  endtask

  task automatic pulse_corr(input logic [HADDR_W-1:0] addr);
    @(posedge clk);
    #0.1;
    log_corr      = 1'b1;
    log_corr_addr = addr;
    @(posedge clk);
    #0.1;
    log_corr = 1'b0;
  endtask

  task automatic test_ecc_and_interrupts();
    // counts, addresses and saturation
    log_corr_bits = 2'd2;
    pulse_corr(22'h12344);
    expect_reg(ECC_CORR_ADDR_OFFSET, 32'h12344 | (32'd2 << ECC_CORR_ADDR_BITS_LSB));
    log_corr_bits = 2'd1;
    pulse_corr(22'h3FFFFC);
    expect_reg(ECC_CORR_COUNT_OFFSET, 32'd2);
    expect_reg(ECC_CORR_ADDR_OFFSET, 32'h3FFFFC | (32'd1 << ECC_CORR_ADDR_BITS_LSB));
    @(posedge clk);
    #0.1;
    log_uncorr          = 1'b1;
    log_uncorr_addr     = 22'h2A_AAA8;
    log_uncorr_syndrome = 9'h155;
    log_uncorr_s3       = 9'h0A3;
    @(posedge clk);
    #0.1;
    log_uncorr    = 1'b0;
    log_uncorr_s3 = 9'h1FF;
    expect_reg(ECC_UNCORR_COUNT_OFFSET, 32'd1);
    expect_reg(ECC_UNCORR_ADDR_OFFSET, 32'h2A_AAA8);
    expect_reg(ECC_UNCORR_SYND_OFFSET, 32'h155 | (32'h0A3 << ECC_UNCORR_SYND_S3_LSB));
    write_reg(ECC_CORR_ADDR_OFFSET, 32'h0, 1'b1);

    @(posedge clk);
    #0.1;
    log_corr = 1'b1;
    wait_cycles(70_000);
    #0.1;
    log_corr = 1'b0;
    expect_reg(ECC_CORR_COUNT_OFFSET, 32'hFFFF);
    write_reg(ECC_CORR_COUNT_OFFSET, 32'h0);
    expect_reg(ECC_CORR_COUNT_OFFSET, 32'h0);
    write_reg(ECC_UNCORR_COUNT_OFFSET, 32'hFFFF_FFFF, 1'b0, 4'b0000);
    expect_reg(ECC_UNCORR_COUNT_OFFSET, 32'd1);
    write_reg(ECC_UNCORR_COUNT_OFFSET, 32'h0);

    // raw, enable, status and the pin
    check(irq === 1'b0, "irq high with nothing enabled");
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK | IRQ_RAW_ECC_UNCORR_MASK);
    expect_reg(IRQ_STATUS_OFFSET, 32'h0);
    write_reg(IRQ_EN_OFFSET, IRQ_EN_ECC_UNCORR_MASK);
    expect_reg(IRQ_STATUS_OFFSET, IRQ_STATUS_ECC_UNCORR_MASK);
    check(irq === 1'b1, "irq low with an enabled event");
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_UNCORR_MASK, 1'b0, 4'b1110);
    check(irq === 1'b1, "clear without its byte strobe took effect");
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_UNCORR_MASK);
    check(irq === 1'b0, "irq high after the clear");
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK);
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK);

    // an event in the cycle of its clear is kept
    write_reg(IRQ_EN_OFFSET, IRQ_EN_ECC_CORR_MASK);
    fork
      write_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK);
      begin
        @(posedge clk);
        @(posedge clk);
        #0.1;
        log_corr = 1'b1;
        @(posedge clk);
        #0.1;
        log_corr = 1'b0;
      end
    join
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK);
    check(irq === 1'b1, "event lost in the cycle of its clear");
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, 32'h0);
    write_reg(ECC_CORR_COUNT_OFFSET, 32'h0);
  endtask

  task automatic test_cam_view();
    for (int entry = 0; entry < CAM_ENTRIES; entry++) begin
      cam_act_valid[entry] = 1'(entry % 2);
      cam_act_lsect[entry] = 8'(entry * 13 + 1);
    end
    for (int entry = 0; entry < CAM_ENTRIES; entry++) begin
      expect_reg(CAM_ENTRY_OFFSET + 12'(4 * entry),
                 (32'(entry % 2) << CAM_ENTRY_VALID_LSB) | (32'(entry * 13 + 1) & 32'hFF));
    end
  endtask

  // reads with no idle cycle between them
  task automatic read_back_to_back(input logic [11:0] addrs[$], output logic [31:0] values[$]);
    values.delete();
    @(posedge clk);
    foreach (addrs[index]) begin
      #0.1;
      psel    = 1'b1;
      penable = 1'b0;
      paddr   = addrs[index];
      pwrite  = 1'b0;
      pstrb   = 4'b0000;
      @(posedge clk);
      #0.1;
      penable = 1'b1;
      @(posedge clk);
      check(pready === 1'b0, $sformatf(
            "back-to-back read of 0x%03h without its wait state", addrs[index]));
      @(posedge clk);
      check(pready === 1'b1 && pslverr === 1'b0, $sformatf(
            "back-to-back read of 0x%03h not a clean one-wait read", addrs[index]));
      values.push_back(prdata);
    end
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [31:0] scan_ctrl(input logic phys, input int sect, input int bank,
                                            input int votes);
    return (32'(phys) << BIST_CTRL_PHYS_LSB) | (32'(sect) << BIST_CTRL_SECT_LSB) |
        (32'(bank) << BIST_CTRL_BANK_LSB) | (32'(votes) << BIST_CTRL_VOTES_LSB);
  endfunction

  function automatic logic [31:0] scan_status_word(input logic done, input logic weak_sector,
                                                   input scan_status_e status, input int count,
                                                   input int psect);
    return (32'(done) << BIST_STATUS_DONE_LSB) | (32'(weak_sector) << BIST_STATUS_WEAK_LSB) |
        (32'(status) << BIST_STATUS_STATUS_LSB) | (32'(count) << BIST_STATUS_LOG_COUNT_LSB) |
        (32'(psect) << BIST_STATUS_PSECT_LSB);
  endfunction

  function automatic logic [11:0] log_reg(input int entry, input logic erase_word);
    return erase_word ? BIST_LOG_E_OFFSET + 12'(entry * BIST_LOG_E_STEP) :
        BIST_LOG_P_OFFSET + 12'(entry * BIST_LOG_P_STEP);
  endfunction

  function automatic logic [31:0] log_word(input int entry, input logic erase_word);
    if (entry >= scan_log_count_value) return 32'h0;
    if (erase_word) return 32'(scan_log_value[entry].fail_erase) << BIST_LOG_E_FAIL_LSB;
    return (32'(scan_log_value[entry].fail_program) << BIST_LOG_P_FAIL_LSB) |
        (32'(scan_log_value[entry].code) << BIST_LOG_P_CODE_LSB);
  endfunction

  task automatic randomize_scan_results(input int log_count);
    for (int edge_index = 0; edge_index < SCAN_EDGES; edge_index++) begin
      edge_found_value[edge_index]      = 1'($urandom);
      edge_at_nominal_value[edge_index] = 1'($urandom);
      edge_position_value[edge_index]   = EDGE_W'($urandom);
      edge_margin_value[edge_index]     = MARGIN_W'($urandom);
    end
    // the top bits of the counts, code and margin are set on purpose
    edge_margin_value[0] = -MARGIN_W'(1);
    nominal_fp_value = FAIL_W'($urandom) | (FAIL_W'(1) << (FAIL_W - 1));
    nominal_fe_value = FAIL_W'($urandom);
    scan_log_count_value = log_count;
    for (int entry = 0; entry < SCAN_LOG; entry++) begin
      scan_log_value[entry] = '{
          code: ref_t'($urandom),
          fail_program: FAIL_W'($urandom),
          fail_erase: FAIL_W'($urandom)
      };
    end
    scan_log_value[0].code = 8'hFF;
    scan_log_value[0].fail_program = '1;
    scan_log_value[0].fail_erase = '1;
  endtask

  task automatic wait_scan_done();
    logic [31:0] data;
    for (int poll = 0; poll < 800; poll++) begin
      read_reg(BIST_STATUS_OFFSET, data);
      if ((data & BIST_STATUS_DONE_MASK) != 0) return;
    end
    check(1'b0, "scan never ended");
  endtask

  task automatic test_scan_run();
    logic [11:0] addrs        [$];
    logic [31:0] values       [$];
    int          count_before;

    // limits drive the engine
    write_reg(BIST_LIMIT_OFFSET,
              (32'(13'h1FEC) << BIST_LIMIT_PROGRAM_LSB) | (32'd300 << BIST_LIMIT_ERASE_LSB));
    check(bist.limit_program == -13'sd20 && bist.limit_erase == 13'sd300,
          "limits not driven to the engine");
    expect_reg(BIST_LIMIT_OFFSET,
               (32'(13'h1FEC) << BIST_LIMIT_PROGRAM_LSB) | (32'd300 << BIST_LIMIT_ERASE_LSB));
    write_reg(BIST_LIMIT_OFFSET, BIST_LIMIT_RESET);
    check(bist.limit_program == 13'sd128 && bist.limit_erase == 13'sd128, "limits not restored");

    // logical scan of bank 1 that ends weak
    randomize_scan_results(37);
    scan_status_value = SCAN_OK;
    scan_weak_value = 1'b1;
    scan_cycles_value = SCAN_CYCLES;
    count_before = scan_commands;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 77, 1, BIST_CTRL_VOTES_FIVE) | BIST_CTRL_START_MASK);
    expect_reg(BIST_STATUS_OFFSET, BIST_STATUS_BUSY_MASK,
               BIST_STATUS_BUSY_MASK | BIST_STATUS_DONE_MASK);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 78, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    expect_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 77, 1, BIST_CTRL_VOTES_FIVE));
    wait_scan_done();
    check(scan_commands == count_before + 1, "logical scan not issued once");
    check(
        seen_scan_bank == 1'b1 && seen_scan_sect == 9'd77 && !seen_scan_phys &&
              seen_scan_votes == VOTE_5,
        "scan command fields not passed");
    expect_reg(BIST_STATUS_OFFSET, scan_status_word(1, 1, SCAN_OK, 37, 77 ^ 255));
    expect_reg(BIST_NOMINAL_FP_OFFSET, 32'(nominal_fp_value));
    expect_reg(BIST_NOMINAL_FE_OFFSET, 32'(nominal_fe_value));
    for (int edge_index = 0; edge_index < SCAN_EDGES; edge_index++) begin
      expect_reg(BIST_EDGE_OFFSET + 12'(BIST_EDGE_STEP * edge_index),
                 (32'(edge_position_value[edge_index]) << BIST_EDGE_POSITION_LSB) | (32'($unsigned(
                 edge_margin_value[edge_index]
                 )) << BIST_EDGE_MARGIN_LSB) |
                     (32'(edge_found_value[edge_index]) << BIST_EDGE_FOUND_LSB) |
                     (32'(edge_at_nominal_value[edge_index]) << BIST_EDGE_AT_NOMINAL_LSB));
    end
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK | IRQ_RAW_WEAK_SECTOR_MASK,
               IRQ_RAW_SCAN_DONE_MASK | IRQ_RAW_WEAK_SECTOR_MASK);
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK | IRQ_RAW_WEAK_SECTOR_MASK);

    // every step-log word, written or not
    for (int entry = 0; entry < SCAN_LOG; entry++) begin
      expect_reg(log_reg(entry, 1'b0), log_word(entry, 1'b0));
      expect_reg(log_reg(entry, 1'b1), log_word(entry, 1'b1));
    end

    // log reads next to other reads with no idle cycle
    addrs = '{
        log_reg(5, 1'b0),
        log_reg(6, 1'b1),
        ID_OFFSET,
        log_reg(36, 1'b1),
        log_reg(37, 1'b0),
        log_reg(0, 1'b0),
        BIST_NOMINAL_FE_OFFSET,
        log_reg(63, 1'b1)
    };
    read_back_to_back(addrs, values);
    check(values[0] === log_word(5, 1'b0), "back-to-back log word 5 P");
    check(values[1] === log_word(6, 1'b1), "back-to-back log word 6 E");
    check(values[2] === ID_RESET, "ID after a log read");
    check(values[3] === log_word(36, 1'b1), "back-to-back log word 36 E");
    check(values[4] === 32'h0, "entry at LOG_COUNT not zero");
    check(values[5] === log_word(0, 1'b0), "back-to-back log word 0 P");
    check(values[6] === 32'(nominal_fe_value), "NOMINAL_FE after a log read");
    check(values[7] === 32'h0, "entry 63 not zero");
  endtask

  task automatic test_scan_refusals();
    int count_before;
    count_before = scan_commands;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 12, 0, BIST_CTRL_VOTES_THREE));

    // bank not ready, votes 3, physical outside test mode, logical above 255
    rec_ready_value[0] = 1'b0;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 40, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    rec_ready_value[0] = 1'b1;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 40, 0, 3) | BIST_CTRL_START_MASK, 1'b1);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(1, 40, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 256, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);

    // information block, and start together with abort
    test_on();
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(1, 264, 1, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(1, 100, 1, BIST_CTRL_VOTES_ONE
              ) | BIST_CTRL_START_MASK | BIST_CTRL_ABORT_MASK, 1'b1);
    wait_cycles(4);
    check(scan_commands == count_before, "refused scan start issued a command");
    check(abort_pulses == 0, "refused start with abort sent an abort");
    expect_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 12, 0, BIST_CTRL_VOTES_THREE));

    // start without its byte strobe
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 5, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b0, 4'b0111);
    wait_cycles(4);
    check(scan_commands == count_before, "start without its byte strobe issued a command");

    // a command the engine has not taken yet is busy
    scan_hold_ready = 1'b1;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(1, 263, 1, BIST_CTRL_VOTES_THREE) | BIST_CTRL_START_MASK);
    expect_reg(BIST_STATUS_OFFSET, BIST_STATUS_BUSY_MASK,
               BIST_STATUS_BUSY_MASK | BIST_STATUS_DONE_MASK);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(1, 263, 1, BIST_CTRL_VOTES_THREE) | BIST_CTRL_START_MASK,
              1'b1);
    check(scan_commands == count_before, "engine took a command while not ready");
    test_off();
    scan_hold_ready = 1'b0;

    // last spare as a physical scan ends uncorrectable without a candidate
    randomize_scan_results(3);
    scan_status_value = SCAN_UNCORRECTABLE;
    scan_weak_value   = 1'b0;
    wait_scan_done();
    check(scan_commands == count_before + 1, "physical scan not issued once");
    check(
        seen_scan_bank == 1'b1 && seen_scan_sect == 9'd263 && seen_scan_phys &&
              seen_scan_votes == VOTE_3,
        "physical scan fields not passed");
    expect_reg(BIST_STATUS_OFFSET, scan_status_word(1, 0, SCAN_UNCORRECTABLE, 3, 263));
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), 32'h0, PE_CAND_VALID_MASK);
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK,
               IRQ_RAW_SCAN_DONE_MASK | IRQ_RAW_WEAK_SECTOR_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_scan_abort_and_candidate();
    logic [31:0] data;
    int          count_before;

    // abort of a running scan is one pulse and ends it
    scan_cycles_value = 5000;
    scan_status_value = SCAN_OK;
    scan_weak_value   = 1'b1;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 200, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK);
    wait_cycles(20);
    check(scan_running === 1'b1, "scan not running count_before the abort");
    count_before = abort_pulses;
    write_reg(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, 1'b0, 4'b1000);
    wait_cycles(3);
    check(abort_pulses == count_before + 1, $sformatf(
          "abort high %0d cycles, expected 1", abort_pulses - count_before));
    read_reg(BIST_STATUS_OFFSET, data);
    check(data === scan_status_word(1, 0, SCAN_ABORTED, 0, 200 ^ 255), $sformatf(
          "status after abort 0x%08h", data));
    expect_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 200, 0, BIST_CTRL_VOTES_ONE));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK,
               IRQ_RAW_SCAN_DONE_MASK | IRQ_RAW_WEAK_SECTOR_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);

    // abort with no scan running changes nothing here
    count_before = scan_commands;
    write_reg(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK);
    wait_cycles(3);
    check(scan_commands == count_before && !scan_running, "abort while idle started a scan");
    expect_reg(BIST_STATUS_OFFSET, scan_status_word(1, 0, SCAN_ABORTED, 0, 200 ^ 255));
    expect_reg(IRQ_RAW_OFFSET, 32'h0, IRQ_RAW_SCAN_DONE_MASK | IRQ_RAW_WEAK_SECTOR_MASK);

    // uncorrectable logical scan leaves a candidate in its own bank
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      scan_cycles_value = SCAN_CYCLES;
      scan_status_value = SCAN_UNCORRECTABLE;
      scan_weak_value   = 1'b0;
      randomize_scan_results(1);
      write_reg(IRQ_EN_OFFSET, IRQ_EN_SCAN_DONE_MASK);
      write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 45 + bank, bank, BIST_CTRL_VOTES_ONE
                ) | BIST_CTRL_START_MASK);
      check(irq === 1'b0, "irq high count_before the scan ended");
      wait_scan_done();
      check(irq === 1'b1, "irq low after an enabled scan end");
      expect_reg(pe_reg(PE_CAND_OFFSET, bank),
                 PE_CAND_VALID_MASK | (32'(PE_CAND_KIND_SCAN_UNCORRECTABLE) << PE_CAND_KIND_LSB) |
                     32'(45 + bank));
      expect_reg(pe_reg(PE_CAND_OFFSET, 1 - bank), 32'h0, PE_CAND_VALID_MASK);
      write_reg(pe_reg(PE_CAND_OFFSET, bank), PE_CAND_VALID_MASK);
      expect_reg(pe_reg(PE_CAND_OFFSET, bank), 32'h0, PE_CAND_VALID_MASK);
      write_reg(IRQ_RAW_OFFSET, '1);
      check(irq === 1'b0, "irq high after the clear");
      write_reg(IRQ_EN_OFFSET, 32'h0);
    end

    // a weak scan that ends OK leaves no candidate
    scan_status_value = SCAN_OK;
    scan_weak_value   = 1'b1;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 9, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK);
    wait_scan_done();
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), 32'h0, PE_CAND_VALID_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask


  // ---------------------------------------------------------------------------
  // Repair
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] repair_ctrl(input int bank, input int sect,
                                              input repair_mode_e mode, input int line);
    return (32'(bank) << REPAIR_CTRL_BANK_LSB) | (32'(sect) << REPAIR_CTRL_SECT_LSB) |
        (32'(mode) << REPAIR_CTRL_MODE_LSB) | (32'(line) << REPAIR_CTRL_LINE_LSB);
  endfunction

  function automatic logic [31:0] repair_cmd_word(input int bank, input int sect,
                                                  input repair_mode_e mode, input int line,
                                                  input logic auto_issue);
    return (32'(bank) << REPAIR_CMD_BANK_LSB) | (32'(sect) << REPAIR_CMD_SECT_LSB) |
        (32'(mode) << REPAIR_CMD_MODE_LSB) | (32'(line) << REPAIR_CMD_LINE_LSB) |
        (32'(auto_issue) << REPAIR_CMD_AUTO_LSB);
  endfunction

  function automatic logic [31:0] repair_status_word(
      input logic busy, input logic done, input repair_status_e status, input int retired,
      input int spare, input int fail_line);
    return (32'(busy) << REPAIR_STATUS_BUSY_LSB) | (32'(done) << REPAIR_STATUS_DONE_LSB) |
        (32'(status) << REPAIR_STATUS_STATUS_LSB) |
        (32'(retired) << REPAIR_STATUS_RETIRED_LSB) | (32'(spare) << REPAIR_STATUS_SPARE_LSB) |
        (32'(fail_line) << REPAIR_STATUS_FAIL_LINE_LSB);
  endfunction

  function automatic logic [31:0] cand_word(input int kind, input int sect, input int line);
    return PE_CAND_VALID_MASK | (32'(kind) << PE_CAND_KIND_LSB) |
        (32'(line) << PE_CAND_LINE_LSB) | (32'(sect) << PE_CAND_LSECT_LSB);
  endfunction

  task automatic wait_repair_done();
    logic [31:0] data;
    for (int poll = 0; poll < 200; poll++) begin
      read_reg(REPAIR_STATUS_OFFSET, data);
      if ((data & REPAIR_STATUS_DONE_MASK) != 0) return;
    end
    check(1'b0, "repair never ended");
  endtask

  task automatic wait_repair_commands(input int count);
    for (int cycle = 0; cycle < 200; cycle++) begin
      if (repair_commands >= count) return;
      wait_cycles(1);
    end
    check(1'b0, $sformatf("repair engine saw %0d commands, expected %0d", repair_commands, count));
  endtask

  task automatic write_patch_data(input line_t data);
    for (int word = 0; word < REPAIR_DATA_COUNT; word++) begin
      write_reg(REPAIR_DATA_OFFSET + 12'(REPAIR_DATA_STEP * word), data[32*word+:32]);
    end
  endtask

  task automatic write_patch_data_hi(input line_t data);
    for (int word = 0; word < REPAIR_DATA_HI_COUNT; word++) begin
      write_reg(REPAIR_DATA_HI_OFFSET + 12'(REPAIR_DATA_HI_STEP * word), data[32*word+:32]);
    end
  endtask

  task automatic write_pe_data(input int bank, input line_t data);
    for (int word = 0; word < PE_DATA_COUNT; word++) begin
      write_reg(pe_reg(PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32]);
    end
  endtask

  // logical command that the engine stub ends with the given status
  task automatic run_pe(input int bank, input logic erase, input int sect, input int line,
                        input pe_status_e status);
    engine_status[bank] = status;
    write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(0, sect, line));
    write_reg(pe_reg(PE_CTRL_OFFSET, bank), PE_CTRL_START_MASK | 32'(erase));
    wait_pe_done(bank);
    engine_status[bank] = PE_OK;
  endtask

  // logical scan that the engine stub ends with the given status
  task automatic run_scan(input int bank, input int sect, input scan_status_e status,
                          input logic weak_sector);
    scan_cycles_value = SCAN_CYCLES;
    scan_status_value = status;
    scan_weak_value   = weak_sector;
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, sect, bank, BIST_CTRL_VOTES_ONE
              ) | BIST_CTRL_START_MASK);
    wait_scan_done();
  endtask

  task automatic test_repair_manual();
    line_t data;
    int    count_before;

    // patch command of each bank, ended OK
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      data = {$urandom, $urandom, $urandom, $urandom};
      write_patch_data(data);
      for (int word = 0; word < REPAIR_DATA_COUNT; word++) begin
        expect_reg(REPAIR_DATA_OFFSET + 12'(REPAIR_DATA_STEP * word), data[32*word+:32]);
      end
      repair_status_value  = REPAIR_OK;
      repair_spare_value   = 3'(3 + bank);
      repair_retired_value = 4'd1;
      count_before         = repair_commands;
      write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(bank, 200 + bank, REPAIR_PATCH, 77
                ) | REPAIR_CTRL_START_MASK);
      expect_reg(REPAIR_STATUS_OFFSET, REPAIR_STATUS_BUSY_MASK,
                 REPAIR_STATUS_BUSY_MASK | REPAIR_STATUS_DONE_MASK);
      expect_reg(STATUS_OFFSET, STATUS_REPAIR_BUSY_MASK, STATUS_REPAIR_BUSY_MASK);
      expect_reg(REPAIR_CTRL_OFFSET, repair_ctrl(bank, 200 + bank, REPAIR_PATCH, 77));
      expect_reg(REPAIR_CMD_OFFSET, repair_cmd_word(bank, 200 + bank, REPAIR_PATCH, 77, 0));
      wait_repair_done();
      check(repair_commands == count_before + 1, "repair command not issued once");
      check(
          seen_repair_bank == 1'(bank) && seen_repair_lsect == 8'(200 + bank) &&
                seen_repair_mode == REPAIR_PATCH && seen_repair_line == 9'd77,
          "repair command fields not passed");
      check(seen_repair_data == data, "patch data not passed");
      expect_reg(REPAIR_STATUS_OFFSET, repair_status_word(0, 1, REPAIR_OK, 1, 3 + bank, 0));
      expect_reg(STATUS_OFFSET, 32'h0, STATUS_REPAIR_BUSY_MASK);
      expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_DONE_MASK,
                 IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
      write_reg(IRQ_RAW_OFFSET, '1);
    end

    // failures raise REPAIR_FAILED and drive the pin when enabled
    write_reg(IRQ_EN_OFFSET, IRQ_EN_REPAIR_FAILED_MASK);
    repair_status_value    = REPAIR_UNCORRECTABLE;
    repair_spare_value     = 3'd6;
    repair_retired_value   = 4'd2;
    repair_fail_line_value = 9'h1A5;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 5, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    expect_reg(REPAIR_STATUS_OFFSET, repair_status_word(1, 0, REPAIR_OK, 0, 0, 0));
    check(irq === 1'b0, "irq high before the repair ended");
    wait_repair_done();
    check(seen_repair_mode == REPAIR_COPY && seen_repair_lsect == 8'd5,
          "copy command fields not passed");
    check(irq === 1'b1, "irq low after a failed repair");
    expect_reg(REPAIR_STATUS_OFFSET, repair_status_word(0, 1, REPAIR_UNCORRECTABLE, 2, 6, 'h1A5));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_FAILED_MASK,
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_FAILED_MASK);
    check(irq === 1'b0, "irq high after the clear");

    // every spare retired, and a refusal by the engine itself
    repair_status_value  = REPAIR_NO_SPARE;
    repair_retired_value = 4'd8;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 255, REPAIR_NO_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    check(
        seen_repair_mode == REPAIR_NO_COPY && seen_repair_bank == 1'b1 &&
              seen_repair_lsect == 8'd255,
        "no-copy command fields not passed");
    expect_reg(REPAIR_STATUS_OFFSET, repair_status_word(0, 1, REPAIR_NO_SPARE, 8, 6, 'h1A5));
    repair_status_value = REPAIR_REFUSED;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 0, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    expect_reg(REPAIR_STATUS_OFFSET,
               REPAIR_STATUS_DONE_MASK | (32'(REPAIR_REFUSED) << REPAIR_STATUS_STATUS_LSB),
               REPAIR_STATUS_DONE_MASK | REPAIR_STATUS_STATUS_MASK);
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_FAILED_MASK,
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, 32'h0);
    repair_status_value    = REPAIR_OK;
    repair_retired_value   = '0;
    repair_fail_line_value = '0;
  endtask

  // Bank 1 runs in BCH mode. A PATCH start with an odd LINE is refused there
  // and taken in SECDED mode, and the pair data goes to the engine from
  // REPAIR_DATA and REPAIR_DATA_HI or from a program candidate.
  task automatic test_repair_bch();
    line_t data;
    line_t data_hi;
    line_t cand_hi;
    int    count_before;

    rec_use_value[1] = MODE_BCH;
    data              = {$urandom, $urandom, $urandom, $urandom};
    data_hi           = {$urandom, $urandom, $urandom, $urandom};
    write_patch_data(data);
    write_patch_data_hi(data_hi);
    for (int word = 0; word < REPAIR_DATA_HI_COUNT; word++) begin
      expect_reg(REPAIR_DATA_HI_OFFSET + 12'(REPAIR_DATA_HI_STEP * word), data_hi[32*word+:32]);
    end

    // odd line refused in BCH mode only
    count_before = repair_commands;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 20, REPAIR_PATCH, 101) | REPAIR_CTRL_START_MASK,
              1'b1);
    wait_cycles(6);
    check(repair_commands == count_before, "odd PATCH line in BCH mode issued a command");
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 20, REPAIR_PATCH, 101) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    check(
        repair_commands == count_before + 1 && seen_repair_bank == 1'b0 &&
          seen_repair_line == 9'd101,
        "odd PATCH line in SECDED mode not issued");

    // an odd line of another mode is no patch line
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 21, REPAIR_COPY, 101) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    check(repair_commands == count_before + 2 && seen_repair_mode == REPAIR_COPY,
          "COPY with an odd LINE in BCH mode not issued");

    // even line, both halves of the pair passed
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 22, REPAIR_PATCH, 100) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    check(
        repair_commands == count_before + 3 && seen_repair_bank == 1'b1 &&
          seen_repair_mode == REPAIR_PATCH && seen_repair_line == 9'd100,
        "even PATCH line in BCH mode not issued");
    check(seen_repair_data == data && seen_repair_data_hi == data_hi, "patch pair data not passed");

    // The program registers that give the second line of a candidate are
    // not part of this block yet, so their output is forced here.
    cand_hi = {$urandom, $urandom, $urandom, $urandom};
    force u_dut.pe_cand_data_hi[1] = cand_hi;
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_pe_data(1, data);
    run_pe(1, 1'b0, 93, 64, PE_EXHAUSTED);
    release u_dut.pe_cand_data_hi[1];
    write_patch_data_hi(~cand_hi);
    count_before = repair_commands;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_commands(count_before + 1);
    check(seen_repair_bank == 1'b1 && seen_repair_mode == REPAIR_PATCH && seen_repair_line == 9'd64,
          "pair program candidate not issued as PATCH");
    check(seen_repair_data == data && seen_repair_data_hi == cand_hi,
          "pair program candidate data not kept");
    wait_repair_done();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_reg(IRQ_RAW_OFFSET, '1);
    rec_use_value[1] = MODE_SECDED;
  endtask

  task automatic write_pe_data_hi(input int bank, input line_t data);
    for (int word = 0; word < PE_DATA_HI_COUNT; word++) begin
      write_reg(pe_reg(PE_DATA_HI_OFFSET, bank) + 12'(PE_DATA_HI_STEP * word), data[32*word+:32]);
    end
  endtask

  // A command keeps the address and data of its start. The engine holds off
  // the command while PE_ADDR, PE_DATA and PE_DATA_HI are rewritten, and the
  // command it takes, the pair candidate included, must carry the old values.
  task automatic test_pe_start_capture();
    line_t data;
    line_t data_hi;
    line_t late_data;
    line_t late_hi;
    int    count_before;

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      data      = {$urandom, $urandom, $urandom, $urandom};
      data_hi   = {$urandom, $urandom, $urandom, $urandom};
      late_data = ~data;
      late_hi   = ~data_hi;
      write_pe_data(bank, data);
      write_pe_data_hi(bank, data_hi);
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(0, 40 + bank, 10));
      count_before            = engine_commands[bank];
      engine_hold_ready[bank] = 1'b1;
      write_reg(pe_reg(PE_CTRL_OFFSET, bank), PE_CTRL_START_MASK | PE_CTRL_OP_PROGRAM);
      expect_reg(pe_reg(PE_STATUS_OFFSET, bank), PE_STATUS_BUSY_MASK, PE_STATUS_BUSY_MASK);

      // rewrite the slot while the command waits
      write_pe_data(bank, late_data);
      write_pe_data_hi(bank, late_hi);
      write_reg(pe_reg(PE_ADDR_OFFSET, bank), pe_address(0, 50 + bank, 12));
      wait_cycles(3);
      check(engine_commands[bank] == count_before, "command taken while the engine held it off");
      engine_hold_ready[bank] = 1'b0;
      wait_pe_done(bank);
      check(engine_commands[bank] == count_before + 1, "waiting program not issued once");
      check(seen_addr[bank].psect == 9'(40 + bank) && seen_addr[bank].line == 9'd10,
            "program address changed after its start");
      check(seen_lsect_valid[bank] && seen_lsect[bank] == 8'(40 + bank),
            "logical sector changed after its start");
      check(seen_data[bank] == data, "program data changed after its start");
      check(seen_data_hi[bank] == data_hi, "pair program data changed after its start");
    end

    // exhausted pair program of bank 1 in BCH mode, repaired from its candidate
    rec_use_value[1] = MODE_BCH;
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_pe_data(1, data);
    write_pe_data_hi(1, data_hi);
    write_reg(pe_reg(PE_ADDR_OFFSET, 1), pe_address(0, 95, 66));
    engine_status[1]     = PE_EXHAUSTED;
    engine_hold_ready[1] = 1'b1;
    write_reg(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK | PE_CTRL_OP_PROGRAM);
    write_pe_data(1, late_data);
    write_pe_data_hi(1, late_hi);
    engine_hold_ready[1] = 1'b0;
    wait_pe_done(1);
    engine_status[1] = PE_OK;
    expect_reg(
        pe_reg(PE_CAND_OFFSET, 1),
        PE_CAND_VALID_MASK | (32'd1 << PE_CAND_KIND_LSB) | (32'd66 << PE_CAND_LINE_LSB) | 32'd95,
        PE_CAND_VALID_MASK | PE_CAND_KIND_MASK | PE_CAND_LINE_MASK | PE_CAND_LSECT_MASK);
    write_patch_data(late_data);
    write_patch_data_hi(late_hi);
    count_before = repair_commands;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_commands(count_before + 1);
    check(
        seen_repair_bank == 1'b1 && seen_repair_mode == REPAIR_PATCH &&
          seen_repair_lsect == 8'd95 && seen_repair_line == 9'd66,
        "pair program candidate not issued as PATCH");
    check(seen_repair_data == data && seen_repair_data_hi == data_hi,
          "pair program candidate data not the data of its start");
    wait_repair_done();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_reg(IRQ_RAW_OFFSET, '1);
    rec_use_value[1] = MODE_SECDED;
  endtask

  task automatic test_repair_refusals();
    logic [31:0] kept;
    int          count_before;

    count_before = repair_commands;
    kept = repair_ctrl(0, 10, REPAIR_COPY, 3);
    write_reg(REPAIR_CTRL_OFFSET, kept);

    // sector above 255 in any mode, bank not ready, record store busy or in error
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 256, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 300, REPAIR_REFRESH, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    rec_ready_value[1] = 1'b0;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 11, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 11, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    rec_ready_value[1] = 1'b1;
    rec_hold_busy[0]   = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 12, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    rec_hold_busy[0]  = 1'b0;
    rec_error_flag[1] = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 12, REPAIR_PATCH, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    rec_error_flag[1] = 1'b0;
    expect_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 11, REPAIR_COPY, 0));
    check(repair_commands == count_before + 1, "refused repair start issued a command");

    // start without its byte strobe
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 13, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK, 1'b0,
              4'b0111);
    wait_cycles(6);
    check(repair_commands == count_before + 1, "start without its byte strobe issued a command");

    // a command the engine has not taken is pending, and a running one is busy
    repair_hold_ready = 1'b1;
    repair_hold_busy  = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 14, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    expect_reg(REPAIR_STATUS_OFFSET, REPAIR_STATUS_BUSY_MASK, REPAIR_STATUS_BUSY_MASK);
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 15, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    check(repair_commands == count_before + 1, "engine took a command while not ready");
    repair_hold_ready = 1'b0;
    wait_repair_commands(count_before + 2);
    wait_cycles(REPAIR_CYCLES + 4);
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 15, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK,
              1'b1);
    expect_reg(REPAIR_STATUS_OFFSET, REPAIR_STATUS_BUSY_MASK,
               REPAIR_STATUS_BUSY_MASK | REPAIR_STATUS_DONE_MASK);
    repair_hold_busy = 1'b0;
    wait_repair_done();
    check(repair_commands == count_before + 2 && seen_repair_lsect == 8'd14,
          "pending repair not issued once");

    // the repair registers are not test-mode registers and write to read-only ones is refused
    write_reg(REPAIR_STATUS_OFFSET, 32'h0, 1'b1);
    write_reg(REPAIR_CMD_OFFSET, 32'h0, 1'b1);
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_auto_repair();
    line_t data;
    line_t other_data;
    int    count_before;

    // erase candidate waits for AUTO_REPAIR, then goes as NO_COPY
    count_before = repair_commands;
    run_pe(0, 1'b1, 33, 0, PE_EXHAUSTED);
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), cand_word(PE_CAND_KIND_ERASE, 33, 0));
    wait_cycles(10);
    check(repair_commands == count_before, "candidate issued without AUTO_REPAIR");
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_commands(count_before + 1);
    check(
        seen_repair_bank == 1'b0 && seen_repair_lsect == 8'd33 &&
              seen_repair_mode == REPAIR_NO_COPY,
        "erase candidate not issued as NO_COPY");
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), 32'h0, PE_CAND_VALID_MASK);
    expect_reg(REPAIR_CMD_OFFSET, repair_cmd_word(0, 33, REPAIR_NO_COPY, 0, 1));
    wait_repair_done();
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_DONE_MASK,
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);

    // program candidate keeps its line and data while the slot runs other commands
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    data = {$urandom, $urandom, $urandom, $urandom};
    other_data = ~data;
    write_pe_data(1, data);
    run_pe(1, 1'b0, 91, 300, PE_EXHAUSTED);
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), cand_word(PE_CAND_KIND_PROGRAM, 91, 300));
    write_pe_data(1, other_data);
    run_pe(1, 1'b0, 92, 17, PE_OK);
    check(seen_data[1] == other_data, "second program data not passed");
    count_before = repair_commands;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_commands(count_before + 1);
    check(
        seen_repair_bank == 1'b1 && seen_repair_lsect == 8'd91 &&
              seen_repair_mode == REPAIR_PATCH && seen_repair_line == 9'd300,
        "program candidate not issued as PATCH");
    check(seen_repair_data == data, "program candidate data not kept");
    wait_repair_done();

    // uncorrectable scan goes as COPY while AUTO_REPAIR is set
    count_before = repair_commands;
    run_scan(0, 120, SCAN_UNCORRECTABLE, 1'b0);
    wait_repair_commands(count_before + 1);
    check(
        seen_repair_bank == 1'b0 && seen_repair_lsect == 8'd120 && seen_repair_mode == REPAIR_COPY,
        "uncorrectable scan not issued as COPY");
    wait_repair_done();

    // weak scan: no candidate without AUTO_REPAIR, a SCAN_WEAK one with it
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    run_scan(1, 130, SCAN_OK, 1'b1);
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), 32'h0, PE_CAND_VALID_MASK);
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    repair_hold_ready = 1'b1;
    count_before      = repair_commands;
    run_scan(1, 131, SCAN_OK, 1'b1);
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), cand_word(PE_CAND_KIND_SCAN_WEAK, 131, 0));
    expect_reg(REPAIR_STATUS_OFFSET, REPAIR_STATUS_BUSY_MASK, REPAIR_STATUS_BUSY_MASK);
    expect_reg(REPAIR_CMD_OFFSET, repair_cmd_word(1, 131, REPAIR_COPY, 0, 1));
    repair_hold_ready = 1'b0;
    wait_repair_commands(count_before + 1);
    check(seen_repair_lsect == 8'd131 && seen_repair_mode == REPAIR_COPY,
          "weak scan not issued as COPY");
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), 32'h0, PE_CAND_VALID_MASK);
    wait_repair_done();

    // a candidate replaced while its command waits for the engine stays
    repair_hold_ready = 1'b1;
    count_before      = repair_commands;
    run_pe(0, 1'b1, 40, 0, PE_EXHAUSTED);
    wait_cycles(2);
    expect_reg(REPAIR_CMD_OFFSET, repair_cmd_word(0, 40, REPAIR_NO_COPY, 0, 1));
    write_pe_data(0, data);
    run_pe(0, 1'b0, 41, 5, PE_EXHAUSTED);
    repair_hold_ready = 1'b0;
    wait_repair_commands(count_before + 1);
    check(seen_repair_lsect == 8'd40, "first candidate not issued first");
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), cand_word(PE_CAND_KIND_PROGRAM, 41, 5));
    wait_repair_commands(count_before + 2);
    check(
        seen_repair_lsect == 8'd41 && seen_repair_mode == REPAIR_PATCH &&
              seen_repair_line == 9'd5 && seen_repair_data == data,
        "replacing candidate not issued after the first");
    wait_repair_done();

    // a candidate waits while its bank is not ready, its store busy or in error
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    run_pe(1, 1'b1, 60, 0, PE_EXHAUSTED);
    count_before = repair_commands;
    for (int cause = 0; cause < 3; cause++) begin
      rec_ready_value[1] = cause != 0;
      rec_hold_busy[1]   = cause == 1;
      rec_error_flag[1]  = cause == 2;
      write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
      wait_cycles(10);
      check(repair_commands == count_before, $sformatf(
            "candidate issued to a bank that cannot take it, cause %0d", cause));
      write_reg(REPAIR_CFG_OFFSET, 32'h0);
    end
    rec_ready_value[1] = 1'b1;
    rec_hold_busy[1]   = 1'b0;
    rec_error_flag[1]  = 1'b0;
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), cand_word(PE_CAND_KIND_ERASE, 60, 0));
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_commands(count_before + 1);
    check(seen_repair_lsect == 8'd60 && seen_repair_bank == 1'b1, "waiting candidate not issued");
    wait_repair_done();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_auto_repair_order();
    int count_before;

    // after a bank 0 candidate, both banks pending go bank 1 first, then bank 1 again
    run_pe(0, 1'b1, 69, 0, PE_EXHAUSTED);
    count_before = repair_commands;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_commands(count_before + 1);
    wait_repair_done();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    for (int round = 0; round < 2; round++) begin
      run_pe(0, 1'b1, 70 + round, 0, PE_EXHAUSTED);
      run_pe(1, 1'b1, 80 + round, 0, PE_EXHAUSTED);
      count_before = repair_commands;
      repair_bank_order.delete();
      write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
      wait_repair_commands(count_before + 2);
      wait_repair_done();
      check(
          repair_bank_order.size() == 2 && repair_bank_order[0] == 1'b1 &&
                repair_bank_order[1] == 1'b0,
          $sformatf("candidates of both banks not issued in turn, round %0d", round));
      expect_reg(pe_reg(PE_CAND_OFFSET, 0), 32'h0, PE_CAND_VALID_MASK);
      expect_reg(pe_reg(PE_CAND_OFFSET, 1), 32'h0, PE_CAND_VALID_MASK);
      write_reg(REPAIR_CFG_OFFSET, 32'h0);
    end

    // a start in the cycle the candidate becomes issuable goes first
    run_pe(1, 1'b1, 90, 0, PE_EXHAUSTED);
    rec_hold_busy[1] = 1'b1;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    count_before = repair_commands;
    repair_bank_order.delete();
    fork
      write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 99, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
      begin
        @(posedge clk);
        @(posedge clk);
        #0.1;
        rec_hold_busy[1] = 1'b0;
      end
    join
    wait_repair_commands(count_before + 2);
    wait_repair_done();
    check(
        repair_bank_order.size() == 2 && repair_bank_order[0] == 1'b0 &&
              repair_bank_order[1] == 1'b1,
        "start did not go before the candidate");
    check(seen_repair_lsect == 8'd90, "candidate not issued after the start");
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_repair_hold();
    logic [31:0] data;
    int          count_before;

    // commands of other sectors and banks go on while bank 0 sector 50 is relocated
    repair_hold_busy = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 50, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_cycles(3);
    check(repair_running === 1'b1, "repair not running");
    run_pe(0, 1'b0, 51, 2, PE_OK);
    check(seen_lsect[0] == 8'd51, "command of another sector held");
    run_pe(1, 1'b1, 50, 0, PE_OK);
    check(seen_lsect[1] == 8'd50, "command of the other bank held");

    // the relocated sector waits, and its scan is refused
    count_before = engine_commands[0];
    write_reg(pe_reg(PE_ADDR_OFFSET, 0), pe_address(0, 50, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_ERASE);
    wait_cycles(40);
    check(engine_commands[0] == count_before, "command of the relocated sector taken");
    expect_reg(pe_reg(PE_STATUS_OFFSET, 0), PE_STATUS_BUSY_MASK,
               PE_STATUS_BUSY_MASK | PE_STATUS_DONE_MASK);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 50, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    run_scan(1, 50, SCAN_OK, 1'b0);
    test_on();
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(1, 50, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK);
    wait_scan_done();
    test_off();
    check(seen_scan_phys && seen_scan_sect == 9'd50, "physical scan of the sector refused");
    repair_hold_busy = 1'b0;
    wait_repair_done();
    wait_pe_done(0);
    check(
        engine_commands[0] == count_before + 1 && seen_lsect[0] == 8'd50 && seen_op[0] == PE_ERASE,
        "held command not taken after the repair");

    // a command already waiting for the engine when the repair is issued waits too
    engine_hold_ready[0] = 1'b1;
    count_before = engine_commands[0];
    write_reg(pe_reg(PE_ADDR_OFFSET, 0), pe_address(0, 60, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_ERASE);
    repair_hold_busy = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 60, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    engine_hold_ready[0] = 1'b0;
    wait_cycles(40);
    check(engine_commands[0] == count_before, "waiting command taken during the repair");
    repair_hold_busy = 1'b0;
    wait_repair_done();
    wait_pe_done(0);
    check(engine_commands[0] == count_before + 1 && seen_lsect[0] == 8'd60,
          "waiting command not taken after the repair");

    // a sector is held while its repair waits for the engine
    repair_hold_ready = 1'b1;
    count_before = engine_commands[1];
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 80, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    write_reg(pe_reg(PE_ADDR_OFFSET, 1), pe_address(0, 80, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK | PE_CTRL_OP_ERASE);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 80, 1, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    wait_cycles(20);
    check(engine_commands[1] == count_before, "command taken while its repair was pending");
    repair_hold_ready = 1'b0;
    wait_repair_done();
    wait_pe_done(1);
    check(engine_commands[1] == count_before + 1 && seen_lsect[1] == 8'd80,
          "command not taken after the pending repair");

    // a repair issued while a command of the sector runs waits for its end
    write_reg(pe_reg(PE_ADDR_OFFSET, 0), pe_address(0, 70, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_ERASE);
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 70, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    check(!seen_repair_pe_busy, "repair taken while a command of the sector ran");
    read_reg(pe_reg(PE_STATUS_OFFSET, 0), data);
    check((data & PE_STATUS_DONE_MASK) != 0, "command of the sector not ended");
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  // ---------------------------------------------------------------------------
  // Read-disturb counters and refresh
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] sel_word(input int bank, input int sect);
    return (32'(bank) << DISTURB_SEL_BANK_LSB) | (32'(sect) << DISTURB_SEL_SECT_LSB);
  endfunction

  function automatic logic [31:0] entry_reg(input int bank, input int entry);
    return DISTURB_QUEUE_ENTRY_OFFSET + 12'(DISTURB_QUEUE_ENTRY_STEP * (4 * bank + entry));
  endfunction

  function automatic logic [31:0] refresh_status_word(
      input logic busy, input logic done, input repair_status_e status, input int retired,
      input int spare, input int fail_line);
    return (32'(busy) << REFRESH_STATUS_BUSY_LSB) | (32'(done) << REFRESH_STATUS_DONE_LSB) |
        (32'(status) << REFRESH_STATUS_STATUS_LSB) |
        (32'(retired) << REFRESH_STATUS_RETIRED_LSB) | (32'(spare) << REFRESH_STATUS_SPARE_LSB) |
        (32'(fail_line) << REFRESH_STATUS_FAIL_LINE_LSB);
  endfunction

  function automatic logic [31:0] refresh_last_word(input int sect, input int source,
                                                    input int bank, input logic queued);
    return (32'(sect) << REFRESH_LAST_SECT_LSB) | (32'(source) << REFRESH_LAST_SOURCE_LSB) |
        (32'(bank) << REFRESH_LAST_BANK_LSB) | (32'(queued) << REFRESH_LAST_AUTO_LSB);
  endfunction

  function automatic logic [31:0] queued_cmd_word(input int bank, input int psect);
    return (32'(bank) << REPAIR_CMD_BANK_LSB) | (32'(psect) << REPAIR_CMD_SECT_LSB) |
        (32'(REPAIR_CMD_MODE_REFRESH) << REPAIR_CMD_MODE_LSB) | REPAIR_CMD_QUEUED_MASK |
        REPAIR_CMD_AUTO_MASK;
  endfunction

  // entries from the head, the rest of the queue empty
  task automatic set_queue(input int bank, input int psects[$]);
    queue_valid_value[bank] = '0;
    queue_psect_value[bank] = '0;
    foreach (psects[entry]) begin
      queue_valid_value[bank][entry] = 1'b1;
      queue_psect_value[bank][entry] = PSECT_W'(psects[entry]);
    end
  endtask

  task automatic wait_counter_valid();
    logic [31:0] data;
    for (int poll = 0; poll < 10; poll++) begin
      read_reg(DISTURB_SEL_OFFSET, data);
      if ((data & DISTURB_SEL_VALID_MASK) != 0) return;
    end
    check(1'b0, "counter read never became valid");
  endtask

  task automatic wait_refresh_done();
    logic [31:0] data;
    for (int poll = 0; poll < 200; poll++) begin
      read_reg(REFRESH_STATUS_OFFSET, data);
      if ((data & REFRESH_STATUS_DONE_MASK) != 0) return;
    end
    check(1'b0, "refresh never ended");
  endtask

  task automatic clear_candidates();
    write_reg(pe_reg(PE_CAND_OFFSET, 0), PE_CAND_VALID_MASK);
    write_reg(pe_reg(PE_CAND_OFFSET, 1), PE_CAND_VALID_MASK);
  endtask

  task automatic test_disturb_counter_read();
    logic [31:0] data;
    int          requests[NUM_BANKS];

    // threshold goes to both banks
    write_reg(DISTURB_THRESHOLD_OFFSET, 32'hFFF0_1234);
    expect_reg(DISTURB_THRESHOLD_OFFSET, 32'h7FF0_1234);
    check(disturb[0].threshold == 31'h7FF0_1234 && disturb[1].threshold == 31'h7FF0_1234,
          "threshold not driven to the counters");
    write_reg(DISTURB_THRESHOLD_OFFSET, cbr_regs_pkg::DISTURB_THRESHOLD_RESET);
    check(disturb[0].threshold == cbr_pkg::DISTURB_THRESHOLD_RESET, "threshold not restored");

    // slowest answer: VALID and COUNT clear until it, VALID 16 cycles after the write
    disturb_latency = 14;
    requests = disturb_requests;
    write_reg(DISTURB_SEL_OFFSET, sel_word(1, 17) | DISTURB_SEL_VALID_MASK);
    expect_reg(DISTURB_SEL_OFFSET, sel_word(1, 17));
    expect_reg(DISTURB_COUNT_OFFSET, 32'h0);
    wait_cycles(7);
    expect_reg(DISTURB_SEL_OFFSET, sel_word(1, 17) | DISTURB_SEL_VALID_MASK);
    expect_reg(DISTURB_COUNT_OFFSET, 32'(counter_word(1, 17)));
    check(disturb_requests[1] == requests[1] + 1 && disturb_requests[0] == requests[0],
          "counter read not requested once from its bank");

    // a new write clears VALID and COUNT
    write_reg(DISTURB_SEL_OFFSET, sel_word(0, 263));
    expect_reg(DISTURB_SEL_OFFSET, sel_word(0, 263));
    expect_reg(DISTURB_COUNT_OFFSET, 32'h0);
    wait_counter_valid();
    expect_reg(DISTURB_COUNT_OFFSET, 32'(counter_word(0, 263)));

    // The first answer comes in the cycle of the second write, then in the
    // cycle of its request. Only the second sector may be shown.
    for (int latency = 2; latency <= 3; latency++) begin
      disturb_latency = latency;
      write_reg(DISTURB_SEL_OFFSET, sel_word(0, 100 + latency));
      write_reg(DISTURB_SEL_OFFSET, sel_word(0, 200 + latency));
      wait_counter_valid();
      expect_reg(DISTURB_SEL_OFFSET, sel_word(0, 200 + latency) | DISTURB_SEL_VALID_MASK);
      expect_reg(DISTURB_COUNT_OFFSET, 32'(counter_word(0, 200 + latency)));
    end

    // an answer of the other bank is not taken
    disturb_latency = 14;
    write_reg(DISTURB_SEL_OFFSET, sel_word(0, 5));
    write_reg(DISTURB_SEL_OFFSET, sel_word(1, 6));
    wait_cycles(11);
    expect_reg(DISTURB_SEL_OFFSET, sel_word(1, 6));
    wait_counter_valid();
    expect_reg(DISTURB_COUNT_OFFSET, 32'(counter_word(1, 6)));

    // sectors above 263 read 0
    disturb_latency = 5;
    write_reg(DISTURB_SEL_OFFSET, sel_word(1, 300));
    wait_counter_valid();
    expect_reg(DISTURB_COUNT_OFFSET, 32'h0);
    write_reg(DISTURB_SEL_OFFSET, sel_word(1, 511));
    wait_counter_valid();
    expect_reg(DISTURB_SEL_OFFSET, sel_word(1, 511) | DISTURB_SEL_VALID_MASK);
    expect_reg(DISTURB_COUNT_OFFSET, 32'h0);

    // a write without strobes starts nothing
    write_reg(DISTURB_SEL_OFFSET, sel_word(0, 7));
    wait_counter_valid();
    requests = disturb_requests;
    write_reg(DISTURB_SEL_OFFSET, sel_word(1, 9), 1'b0, 4'b0000);
    wait_cycles(8);
    expect_reg(DISTURB_SEL_OFFSET, sel_word(0, 7) | DISTURB_SEL_VALID_MASK);
    expect_reg(DISTURB_COUNT_OFFSET, 32'(counter_word(0, 7)));
    check(disturb_requests == requests, "write without strobes started a counter read");

    // the bridge starts a read as well
    bridge_write(DISTURB_SEL_OFFSET, sel_word(1, 42));
    wait_counter_valid();
    bridge_expect(DISTURB_COUNT_OFFSET, 32'(counter_word(1, 42)));

    // read-only registers of the block refuse writes and keep their value
    write_reg(DISTURB_COUNT_OFFSET, 32'h0, 1'b1);
    expect_reg(DISTURB_COUNT_OFFSET, 32'(counter_word(1, 42)));
    write_reg(DISTURB_QUEUE_OFFSET, 32'h0, 1'b1);
    write_reg(REFRESH_STATUS_OFFSET, 32'h0, 1'b1);
    write_reg(REFRESH_LAST_OFFSET, 32'h0, 1'b1);
    write_reg(REFRESH_COUNT_OFFSET, 32'h0, 1'b1);
    write_reg(entry_reg(1, 3), 32'h0, 1'b1);
    bridge_write(REFRESH_COUNT_OFFSET, 32'h0, 1'b1);
    disturb_latency = 14;
  endtask

  task automatic test_disturb_queue_view();
    int takes [NUM_BANKS];
    int psects[NUM_BANKS] [$];

    takes = disturb_takes;
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    head_ok_value = '1;
    psects[0] = '{12, 256, 263};
    psects[1] = '{5, 6, 7, 260};
    set_queue(0, psects[0]);
    set_queue(1, psects[1]);
    wait_cycles(2);
    expect_reg(DISTURB_QUEUE_OFFSET,
               (32'd4 << DISTURB_QUEUE_COUNT1_LSB) | (32'd3 << DISTURB_QUEUE_COUNT0_LSB));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < REFRESH_QUEUE; entry++) begin
        if (entry < psects[bank].size()) begin
          expect_reg(entry_reg(bank, entry),
                     DISTURB_QUEUE_ENTRY_VALID_MASK | 32'(psects[bank][entry]));
        end else begin
          expect_reg(entry_reg(bank, entry), 32'h0, DISTURB_QUEUE_ENTRY_VALID_MASK);
        end
      end
    end

    // the view follows the queue
    psects[0].delete();
    psects[1] = '{99};
    set_queue(0, psects[0]);
    set_queue(1, psects[1]);
    wait_cycles(2);
    expect_reg(DISTURB_QUEUE_OFFSET, 32'd1 << DISTURB_QUEUE_COUNT1_LSB);
    bridge_expect(entry_reg(1, 0), DISTURB_QUEUE_ENTRY_VALID_MASK | 32'd99);
    expect_reg(entry_reg(1, 1), 32'h0, DISTURB_QUEUE_ENTRY_VALID_MASK);
    expect_reg(entry_reg(0, 0), 32'h0, DISTURB_QUEUE_ENTRY_VALID_MASK);
    check(disturb_takes == takes, "queue head taken without AUTO_REFRESH");
    set_queue(1, psects[0]);
    head_ok_value = '0;
  endtask

  task automatic test_refresh_manual();
    int count_before;
    int refreshes;
    logic [31:0] data;

    clear_candidates();
    write_reg(IRQ_RAW_OFFSET, '1);
    read_reg(REFRESH_COUNT_OFFSET, data);
    refreshes            = int'(data);
    repair_status_value  = REPAIR_OK;
    repair_spare_value   = 3'd5;
    repair_retired_value = 4'd1;
    repair_source_value  = 9'd257;
    repair_hold_ready    = 1'b1;
    count_before         = repair_commands;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(1, 77, REPAIR_REFRESH, 12) | REPAIR_CTRL_START_MASK);
    expect_reg(REPAIR_CMD_OFFSET, repair_cmd_word(1, 77, REPAIR_REFRESH, 0, 0),
               ~REPAIR_CMD_LINE_MASK);
    expect_reg(REFRESH_STATUS_OFFSET, REFRESH_STATUS_BUSY_MASK);
    expect_reg(REPAIR_STATUS_OFFSET, REPAIR_STATUS_BUSY_MASK,
               REPAIR_STATUS_BUSY_MASK | REPAIR_STATUS_DONE_MASK);
    repair_hold_ready = 1'b0;
    wait_refresh_done();
    check(
        repair_commands == count_before + 1 && seen_repair_mode == REPAIR_REFRESH &&
              !seen_repair_queued && seen_repair_bank == 1'b1 && seen_repair_lsect == 8'd77,
        "manual refresh not passed to the engine");
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_OK, 1, 5, 0));
    expect_reg(REPAIR_STATUS_OFFSET, repair_status_word(0, 1, REPAIR_OK, 1, 5, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(77, 257, 1, 0));
    expect_reg(REFRESH_COUNT_OFFSET, 32'(refreshes + 1));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REFRESH_DONE_MASK,
               IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK |
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
    repair_spare_value   = '0;
    repair_retired_value = '0;
  endtask

  task automatic test_refresh_issue();
    int takes[NUM_BANKS];
    int count_before;
    int psects[$];

    clear_candidates();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    repair_status_value = REPAIR_OK;
    count_before        = repair_commands;
    takes               = disturb_takes;

    // no take without a checked head or without AUTO_REFRESH
    psects              = '{40, 41};
    set_queue(0, psects);
    head_ok_value = '0;
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_cycles(20);
    check(disturb_takes == takes && repair_commands == count_before,
          "queue head taken before it was checked");
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    head_ok_value = '1;
    wait_cycles(20);
    check(disturb_takes == takes && repair_commands == count_before,
          "queue head taken without AUTO_REFRESH");

    // the head is taken into the slot and shown in REPAIR_CMD
    repair_hold_ready = 1'b1;
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_cycles(2);
    check(disturb_takes[0] == takes[0] + 1 && disturb_takes[1] == takes[1],
          "queue head not taken once");
    check(seen_take_psect[0] == 9'd40, "head taken was not entry 0");
    expect_reg(REPAIR_CMD_OFFSET, queued_cmd_word(0, 40));
    expect_reg(REFRESH_STATUS_OFFSET, REFRESH_STATUS_BUSY_MASK, REFRESH_STATUS_BUSY_MASK);
    expect_reg(STATUS_OFFSET, STATUS_REPAIR_BUSY_MASK, STATUS_REPAIR_BUSY_MASK);
    check(disturb_takes[0] == takes[0] + 1, "head taken again while the slot was busy");
    repair_hold_ready = 1'b0;
    wait_repair_commands(count_before + 1);
    check(
        seen_repair_queued && seen_repair_psect == 9'd40 && seen_repair_bank == 1'b0 &&
              seen_repair_mode == REPAIR_REFRESH,
        "queued refresh not passed to the engine");
    wait_refresh_done();

    // the next entry follows, and a spare id keeps its ninth bit
    wait_repair_commands(count_before + 2);
    check(seen_repair_queued && seen_repair_psect == 9'd41, "second entry not refreshed");
    wait_refresh_done();
    psects = '{258};
    set_queue(1, psects);
    wait_repair_commands(count_before + 3);
    check(seen_repair_queued && seen_repair_psect == 9'd258 && seen_repair_bank == 1'b1,
          "spare entry not refreshed");
    expect_reg(REPAIR_CMD_OFFSET, queued_cmd_word(1, 258));
    wait_refresh_done();

    // a bank that is not ready, has its store busy or has its record error starts no refresh
    takes = disturb_takes;
    count_before = repair_commands;
    for (int cause = 0; cause < 3; cause++) begin
      rec_ready_value[0] = cause != 0;
      rec_hold_busy[0] = cause == 1;
      rec_error_flag[0] = cause == 2;
      psects = '{50};
      set_queue(0, psects);
      wait_cycles(20);
      check(disturb_takes == takes && repair_commands == count_before, $sformatf(
            "refresh issued to a bank that is not open, cause %0d", cause));
    end

    // the other bank goes on meanwhile
    psects = '{51};
    set_queue(1, psects);
    wait_repair_commands(count_before + 1);
    check(seen_repair_bank == 1'b1 && seen_repair_psect == 9'd51 && disturb_takes[0] == takes[0],
          "open bank held back by a bank with its record error");
    wait_refresh_done();
    rec_ready_value[0] = 1'b1;
    rec_hold_busy[0]   = 1'b0;
    rec_error_flag[0]  = 1'b0;
    wait_repair_commands(count_before + 2);
    check(seen_repair_bank == 1'b0 && seen_repair_psect == 9'd50,
          "head kept back after the bank opened");
    wait_refresh_done();
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    head_ok_value = '0;
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_refresh_order();
    int count_before;
    int psects[$];

    clear_candidates();
    repair_status_value = REPAIR_OK;
    head_ok_value       = '1;

    // a candidate and a head that become issuable in one cycle: candidate first
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    repair_hold_busy = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 3, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    run_pe(1, 1'b1, 66, 0, PE_EXHAUSTED);
    psects = '{70};
    set_queue(0, psects);
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    count_before = repair_commands;
    repair_bank_order.delete();
    repair_hold_busy = 1'b0;
    wait_repair_commands(count_before + 2);
    check(
        repair_bank_order.size() == 2 && repair_bank_order[0] == 1'b1 &&
              repair_bank_order[1] == 1'b0,
        "queue head issued before the candidate");
    check(seen_repair_queued && seen_repair_psect == 9'd70,
          "queue head not issued after the candidate");
    wait_refresh_done();

    // a candidate that cannot be issued holds back no refresh of either bank
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    run_pe(1, 1'b1, 67, 0, PE_EXHAUSTED);
    psects = '{71};
    set_queue(1, psects);
    count_before = repair_commands;
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_repair_commands(count_before + 1);
    check(seen_repair_queued && seen_repair_psect == 9'd71,
          "head held back by a candidate without AUTO_REPAIR");
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), cand_word(PE_CAND_KIND_ERASE, 67, 0));
    wait_refresh_done();
    rec_hold_busy[1] = 1'b1;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    psects = '{72};
    set_queue(0, psects);
    wait_repair_commands(count_before + 2);
    check(seen_repair_queued && seen_repair_psect == 9'd72 && seen_repair_bank == 1'b0,
          "head held back by a candidate of a bank that is not open");
    wait_refresh_done();
    rec_hold_busy[1] = 1'b0;
    wait_repair_commands(count_before + 3);
    check(!seen_repair_queued && seen_repair_lsect == 8'd67 && seen_repair_bank == 1'b1,
          "candidate not issued once its bank opened");
    wait_repair_done();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);

    // both banks with heads take turns, starting with the bank not refreshed last
    psects = '{80, 81};
    set_queue(0, psects);
    psects = '{90, 91};
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    set_queue(1, psects);
    psects = '{80, 81};
    set_queue(0, psects);
    count_before = repair_commands;
    repair_bank_order.delete();
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_repair_commands(count_before + 4);
    wait_refresh_done();
    check(
        repair_bank_order.size() == 4 && repair_bank_order[0] == 1'b1 &&
              repair_bank_order[1] == 1'b0 && repair_bank_order[2] == 1'b1 &&
              repair_bank_order[3] == 1'b0,
        "queue heads of both banks not taken in turn");

    // a manual start in the cycle the head becomes issuable goes first
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    psects = '{95};
    set_queue(1, psects);
    head_ok_value = '0;
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    count_before = repair_commands;
    repair_bank_order.delete();
    fork
      write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 99, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
      begin
        @(posedge clk);
        @(posedge clk);
        #0.1;
        head_ok_value = '1;
      end
    join
    wait_repair_commands(count_before + 2);
    wait_refresh_done();
    check(
        repair_bank_order.size() == 2 && repair_bank_order[0] == 1'b0 &&
              repair_bank_order[1] == 1'b1,
        "start did not go before the queue head");
    check(seen_repair_queued && seen_repair_psect == 9'd95,
          "queue head not issued after the start");
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    head_ok_value = '0;
    clear_candidates();
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_refresh_results();
    logic [31:0] data;
    int          refreshes;
    int          psects    [$];

    clear_candidates();
    write_reg(IRQ_RAW_OFFSET, '1);
    read_reg(REFRESH_COUNT_OFFSET, data);
    refreshes     = int'(data);
    head_ok_value = '1;
    write_reg(IRQ_EN_OFFSET, IRQ_EN_REFRESH_FAILED_MASK);

    // kept on its spare: REFRESH_FAILED, not counted
    repair_status_value = REPAIR_KEPT_ON_SPARE;
    repair_spare_value = 3'd2;
    repair_retired_value = 4'd3;
    repair_source_value = 9'd33;
    psects = '{33};
    set_queue(0, psects);
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_refresh_done();
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_KEPT_ON_SPARE, 3, 2, 0));
    expect_reg(REPAIR_STATUS_OFFSET, repair_status_word(0, 1, REPAIR_KEPT_ON_SPARE, 3, 2, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(33, 33, 0, 1));
    expect_reg(REFRESH_COUNT_OFFSET, 32'(refreshes));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REFRESH_FAILED_MASK,
               IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK |
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    check(irq === 1'b1, "irq low after a failed refresh");
    write_reg(IRQ_RAW_OFFSET, '1);
    check(irq === 1'b0, "irq high after the clear");

    // dropped: no interrupt, not counted, sector 0
    repair_status_value = REPAIR_DROPPED;
    repair_spare_value = '0;
    repair_retired_value = '0;
    repair_source_value = 9'd0;
    psects = '{259};
    set_queue(1, psects);
    wait_refresh_done();
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_DROPPED, 0, 0, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(0, 0, 1, 1));
    expect_reg(REFRESH_COUNT_OFFSET, 32'(refreshes));
    expect_reg(IRQ_RAW_OFFSET, 32'h0,
               IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK |
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);

    // ended OK from a queued spare: counted, with the resolved sector
    write_reg(IRQ_EN_OFFSET, IRQ_EN_REFRESH_DONE_MASK);
    repair_status_value = REPAIR_OK;
    repair_spare_value = 3'd4;
    repair_source_value = 9'd261;
    psects = '{261};
    set_queue(1, psects);
    wait_refresh_done();
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_OK, 0, 4, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(205, 261, 1, 1));
    expect_reg(REFRESH_COUNT_OFFSET, 32'(refreshes + 1));
    expect_reg(IRQ_STATUS_OFFSET, IRQ_STATUS_REFRESH_DONE_MASK);
    check(irq === 1'b1, "irq low after a refresh ended OK");
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, 32'h0);

    // a relocation leaves the refresh registers and raises REPAIR_DONE only
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    repair_spare_value = 3'd1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 8, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_repair_done();
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_OK, 0, 4, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(205, 261, 1, 1));
    expect_reg(REFRESH_COUNT_OFFSET, 32'(refreshes + 1));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_DONE_MASK,
               IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK |
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);

    // the issue of a refresh clears the results until its end
    repair_hold_ready = 1'b1;
    psects = '{44};
    set_queue(0, psects);
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_cycles(2);
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(1, 0, REPAIR_OK, 0, 0, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(205, 261, 1, 1));
    repair_status_value = REPAIR_FAILED_READ;
    repair_source_value = 9'd44;
    repair_hold_ready   = 1'b0;
    wait_refresh_done();
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_FAILED_READ, 0, 1, 0));
    expect_reg(REFRESH_LAST_OFFSET, refresh_last_word(44, 44, 0, 1));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REFRESH_FAILED_MASK,
               IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK |
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    head_ok_value       = '0;
    repair_status_value = REPAIR_OK;
    repair_spare_value  = '0;
    repair_source_value = '0;
  endtask

  task automatic test_refresh_candidate();
    int psects[$];

    clear_candidates();
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    head_ok_value = '1;

    // a double error makes the resolved sector the candidate of its bank
    repair_status_value    = REPAIR_UNCORRECTABLE;
    repair_fail_line_value = 9'h133;
    repair_source_value    = 9'd259;
    psects = '{259};
    set_queue(0, psects);
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_refresh_done();
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(0, 1, REPAIR_UNCORRECTABLE, 0, 0, 'h133));
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), cand_word(PE_CAND_KIND_SCAN_UNCORRECTABLE, 203, 0));
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), 32'h0, PE_CAND_VALID_MASK);
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_REFRESH_FAILED_MASK,
               IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK |
               IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK);

    // a valid candidate is never replaced
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 9, REPAIR_REFRESH, 0) | REPAIR_CTRL_START_MASK);
    wait_refresh_done();
    check(seen_repair_lsect == 8'd9 && !seen_repair_queued, "manual refresh not passed");
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), cand_word(PE_CAND_KIND_SCAN_UNCORRECTABLE, 203, 0));
    run_pe(1, 1'b1, 61, 0, PE_EXHAUSTED);
    psects = '{30};
    set_queue(1, psects);
    wait_refresh_done();
    expect_reg(pe_reg(PE_CAND_OFFSET, 1), cand_word(PE_CAND_KIND_ERASE, 61, 0));

    // a refresh candidate is repaired as COPY
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    write_reg(pe_reg(PE_CAND_OFFSET, 1), PE_CAND_VALID_MASK);
    repair_status_value    = REPAIR_OK;
    repair_fail_line_value = '0;
    write_reg(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK);
    wait_repair_done();
    check(
        seen_repair_lsect == 8'd203 && seen_repair_bank == 1'b0 &&
              seen_repair_mode == REPAIR_COPY && !seen_repair_queued,
        "refresh candidate not repaired as COPY");
    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    head_ok_value       = '0;
    repair_source_value = '0;
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  task automatic test_refresh_hold();
    int count_before;
    int psects[$];

    clear_candidates();
    head_ok_value = '1;

    // a queued refresh names no sector until the engine takes it
    repair_hold_ready = 1'b1;
    psects = '{260};
    set_queue(0, psects);
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_cycles(2);
    check(disturb_takes[0] > 0 && seen_take_psect[0] == 9'd260, "spare head not taken");
    run_scan(0, 204, SCAN_OK, 1'b0);
    check(seen_scan_sect == 9'd204, "scan of a sector refused before the engine took its refresh");
    run_scan(0, 4, SCAN_OK, 1'b0);
    check(seen_scan_sect == 9'd4, "scan of the low bits of a queued spare refused");
    run_pe(0, 1'b1, 204, 0, PE_OK);
    check(seen_lsect[0] == 8'd204, "command of a sector held before the engine took its refresh");

    // once taken, the resolved sector is held
    repair_hold_busy  = 1'b1;
    repair_hold_ready = 1'b0;
    wait_cycles(4);
    check(repair_running === 1'b1 && seen_repair_psect == 9'd260, "queued refresh not running");
    expect_reg(REFRESH_STATUS_OFFSET, refresh_status_word(1, 0, REPAIR_OK, 0, 0, 0));
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 204, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK,
              1'b1);
    run_scan(0, 205, SCAN_OK, 1'b0);
    count_before = engine_commands[0];
    write_reg(pe_reg(PE_ADDR_OFFSET, 0), pe_address(0, 204, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_ERASE);
    wait_cycles(30);
    check(engine_commands[0] == count_before, "command of the refreshed sector taken");
    repair_hold_busy = 1'b0;
    wait_refresh_done();
    wait_pe_done(0);
    check(engine_commands[0] == count_before + 1 && seen_lsect[0] == 8'd204,
          "held command not taken after the refresh");

    // a refresh of a main sector waits for a running user command of that sector
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    psects = '{45};
    set_queue(1, psects);
    write_reg(pe_reg(PE_ADDR_OFFSET, 1), pe_address(0, 45, 0));
    write_reg(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK | PE_CTRL_OP_ERASE);
    write_reg(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK);
    wait_refresh_done();
    check(seen_repair_psect == 9'd45 && !seen_repair_pe_busy,
          "refresh taken while a command of the sector ran");
    write_reg(DISTURB_CTRL_OFFSET, 32'h0);
    head_ok_value = '0;
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  // ---------------------------------------------------------------------------
  // Bridge driver and monitor
  // ---------------------------------------------------------------------------
  // Requests change just after an edge and are sampled at the falling edge,
  // where APB and the bridge are both stable.
  logic [31:0] apb_prdata;
  logic        apb_in_access = 1'b1;
  logic        apb_in_setup = 1'b0;
  int          bridge_takes;
  int          bridge_responses;
  int          bridge_longest_wait;
  logic        bridge_took;

  always @(negedge clk) begin
    apb_prdata    <= prdata;
    apb_in_access <= psel === 1'b1 && penable === 1'b1;
    apb_in_setup  <= psel === 1'b1 && penable === 1'b0;
    if (rst_n !== 1'b1) begin
      bridge_took <= 1'b0;
    end else begin
      checks++;
      if (bridge.rsp_valid !== bridge_took) begin
        errors++;
        $error("bridge rsp_valid %b, take one cycle earlier %b", bridge.rsp_valid, bridge_took);
      end
      if (bridge.req_ready === 1'b1 && bridge.req_valid !== 1'b1) begin
        errors++;
        $error("bridge req_ready without req_valid");
      end
      if (bridge.req_ready === 1'b1 && psel === 1'b1 && penable === 1'b1 && apb_in_setup) begin
        errors++;
        $error("bridge request taken in the first access cycle of an APB transfer");
      end
      if (!apb_in_access && !(psel === 1'b1 && penable === 1'b1) && prdata !== apb_prdata) begin
        errors++;
        $error("prdata changed outside an APB access phase");
      end
      if (bridge.rsp_valid === 1'b1) bridge_responses++;
      bridge_took <= bridge.req_valid === 1'b1 && bridge.req_ready === 1'b1;
      if (bridge.req_valid === 1'b1 && bridge.req_ready === 1'b1) bridge_takes++;
    end
  end

  function automatic logic is_patrol_reg(input logic [11:0] addr);
    return addr >= PATROL_CTRL_OFFSET && addr < PATROL_CTRL_OFFSET + 12'h100;
  endfunction

  // presents the request from the next edge and waits for its response
  task automatic bridge_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                               output logic [31:0] rdata, output logic error, output int waited);
    @(posedge clk);
    #0.1;
    bridge.req_valid = 1'b1;
    bridge.req_write = write;
    bridge.req_addr = addr[11:2];
    bridge.req_wdata = data;
    waited = 0;
    @(negedge clk);
    while (bridge.req_ready !== 1'b1) begin
      waited++;
      @(negedge clk);
    end
    if (waited > bridge_longest_wait) bridge_longest_wait = waited;
    @(posedge clk);
    #0.1;
    bridge.req_valid = 1'b0;
    bridge.req_write = 1'($urandom);
    bridge.req_addr  = 10'($urandom);
    bridge.req_wdata = $urandom;
    @(negedge clk);
    check(bridge.rsp_valid === 1'b1, $sformatf("no bridge response for 0x%03h", addr));
    rdata = bridge.rsp_rdata;
    error = bridge.rsp_error;
  endtask

  task automatic bridge_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic expect_error = 1'b0);
    logic [31:0] rdata;
    logic        error;
    int          waited;
    bridge_access(1'b1, addr, data, rdata, error, waited);
    check(error === expect_error, $sformatf(
          "bridge write 0x%03h = 0x%08h: rsp_error %b, expected %b", addr, data, error, expect_error
          ));
    check(rdata === 32'h0, $sformatf("bridge write 0x%03h returned data 0x%08h", addr, rdata));
  endtask

  task automatic bridge_read(input logic [11:0] addr, output logic [31:0] data,
                             input logic expect_error = 1'b0);
    logic error;
    int   waited;
    bridge_access(1'b0, addr, $urandom, data, error, waited);
    check(error === expect_error, $sformatf(
          "bridge read 0x%03h: rsp_error %b, expected %b", addr, error, expect_error));
    if (expect_error) check(data === 32'h0, $sformatf("refused bridge read 0x%03h data", addr));
  endtask

  task automatic bridge_expect(input logic [11:0] addr, input logic [31:0] expected,
                               input logic [31:0] mask = '1);
    logic [31:0] data;
    bridge_read(addr, data);
    check(
        (data & mask) === (expected & mask), $sformatf(
        "bridge read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask
        ));
  endtask

  // ---------------------------------------------------------------------------
  // Bridge tests
  // ---------------------------------------------------------------------------
  task automatic test_bridge_alone();
    logic [31:0] data;
    logic [31:0] status;
    int          count_before;

    bridge_expect(ID_OFFSET, ID_RESET);
    bridge_write(ID_OFFSET, 32'h0, 1'b1);
    bridge_read(12'h0FC, data, 1'b1);
    bridge_write(12'h0FC, 32'h1234_5678, 1'b1);

    // full-word writes reach every byte
    bridge_write(pe_reg(PE_DATA_OFFSET, 0), 32'hA1B2_C3D4);
    expect_reg(pe_reg(PE_DATA_OFFSET, 0), 32'hA1B2_C3D4);
    write_reg(CFG_NOMINAL_REF_OFFSET, 32'd77);
    bridge_expect(CFG_NOMINAL_REF_OFFSET, 32'd77);
    bridge_write(CFG_NOMINAL_REF_OFFSET, 32'hFFFF_FF80);
    expect_reg(CFG_NOMINAL_REF_OFFSET, 32'd128);
    check(cfg.nominal_ref == 8'd128, "bridge write did not reach the configuration");

    // status port against the stubs, and against the register
    check(bridge.status === 32'(rec_ready_value) << STATUS_BANK_READY_LSB, $sformatf(
          "bridge status 0x%08h with idle units and both banks ready", bridge.status));
    read_reg(STATUS_OFFSET, status);
    check(bridge.status === status, $sformatf(
          "bridge status 0x%08h, STATUS register 0x%08h", bridge.status, status));
    engine_hold_busy = 2'b10;
    rec_hold_busy    = 2'b01;
    wait_cycles(1);
    check(
        bridge.status === ((32'(rec_ready_value) << STATUS_BANK_READY_LSB) |
                             (32'b10 << STATUS_PE_BUSY_LSB) | (32'b01 << STATUS_REC_BUSY_LSB)),
        $sformatf("bridge status 0x%08h with busy engines", bridge.status));
    engine_hold_busy = '0;
    rec_hold_busy    = '0;

    // test mode, test-mode registers and read-only fields
    bridge_write(RAW_ADDR_OFFSET, 32'h1, 1'b1);
    bridge_read(rec_reg(REC_STATUS_OFFSET, 0), data, 1'b1);
    bridge_write(TEST_CTRL_OFFSET, TEST_KEY);
    expect_reg(STATUS_OFFSET, STATUS_TEST_MODE_MASK, STATUS_TEST_MODE_MASK);
    check(
        bridge.status === ((32'(rec_ready_value) << STATUS_BANK_READY_LSB) | STATUS_TEST_MODE_MASK),
        "bridge status misses test mode");
    bridge_write(RAW_ADDR_OFFSET, 32'h0000_0123);
    bridge_expect(RAW_ADDR_OFFSET, 32'h0000_0123);
    bridge_write(RAW_STATUS_OFFSET, 32'h0, 1'b1);
    bridge_write(TEST_CTRL_OFFSET, 32'h0);
    expect_reg(STATUS_OFFSET, 32'h0, STATUS_TEST_MODE_MASK);

    // a refused command start issues nothing
    engine_hold_busy[0] = 1'b1;
    count_before        = engine_commands[0];
    bridge_write(pe_reg(PE_ADDR_OFFSET, 0), pe_address(0, 5, 6));
    bridge_write(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK, 1'b1);
    engine_hold_busy[0] = 1'b0;
    bridge_write(pe_reg(PE_ADDR_OFFSET, 0), pe_address(1, 5, 6));
    bridge_write(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK, 1'b1);
    wait_cycles(4);
    check(engine_commands[0] == count_before, "refused bridge start issued a command");

    // an accepted one runs
    bridge_write(pe_reg(PE_ADDR_OFFSET, 0), pe_address(0, 5, 6));
    bridge_write(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK);
    wait_pe_done(0);
    check(engine_commands[0] == count_before + 1, "bridge start not issued once");
    check(seen_addr[0].psect == 9'd5 && seen_addr[0].line == 9'd6, "bridge start address");
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  // one APB access with the bridge request presented in its setup cycle
  task automatic apb_and_bridge(
      input logic apb_write, input logic [11:0] apb_addr, input logic [31:0] apb_data,
      input logic bridge_write_op, input logic [11:0] bridge_addr, input logic [31:0] bridge_data,
      output logic [31:0] apb_rdata, output logic apb_error, output logic [31:0] bridge_rdata,
      output logic bridge_error, output int waited);
    fork
      apb_access(apb_write, apb_addr, apb_data, 4'hf, apb_rdata, apb_error);
      bridge_access(bridge_write_op, bridge_addr, bridge_data, bridge_rdata, bridge_error, waited);
    join
  endtask

  task automatic test_bridge_collide();
    logic [31:0] apb_rdata;
    logic [31:0] bridge_rdata;
    logic        apb_error;
    logic        bridge_error;
    int          waited;

    // writes to one register, APB first
    apb_and_bridge(1'b1, CFG_PV_OFFSET_OFFSET, 32'd3, 1'b1, CFG_PV_OFFSET_OFFSET, 32'd9, apb_rdata,
                   apb_error, bridge_rdata, bridge_error, waited);
    check(waited == 2, $sformatf("bridge waited %0d cycles behind one APB setup", waited));
    check(!apb_error && !bridge_error, "clean writes refused");
    expect_reg(CFG_PV_OFFSET_OFFSET, 32'd9);

    // APB read sees the old value, the bridge read the APB write
    apb_and_bridge(1'b0, CFG_PV_OFFSET_OFFSET, 32'd0, 1'b1, CFG_PV_OFFSET_OFFSET, 32'd21, apb_rdata,
                   apb_error, bridge_rdata, bridge_error, waited);
    check(apb_rdata === 32'd9, $sformatf("APB read 0x%08h beside a bridge write", apb_rdata));
    apb_and_bridge(1'b1, CFG_PV_OFFSET_OFFSET, 32'd44, 1'b0, CFG_PV_OFFSET_OFFSET, 32'd0, apb_rdata,
                   apb_error, bridge_rdata, bridge_error, waited);
    check(bridge_rdata === 32'd44, $sformatf("bridge read 0x%08h after an APB write", bridge_rdata
          ));

    // a refusal on one master does not leak to the other
    apb_and_bridge(1'b0, ID_OFFSET, 32'd0, 1'b1, ID_OFFSET, 32'd0, apb_rdata, apb_error,
                   bridge_rdata, bridge_error, waited);
    check(!apb_error && apb_rdata === ID_RESET, "APB read disturbed by a refused bridge write");
    check(bridge_error, "bridge write of ID not refused");
    apb_and_bridge(1'b1, ID_OFFSET, 32'd0, 1'b0, ID_OFFSET, 32'd0, apb_rdata, apb_error,
                   bridge_rdata, bridge_error, waited);
    check(apb_error, "APB write of ID not refused");
    check(!bridge_error && bridge_rdata === ID_RESET, "bridge read disturbed by an APB refusal");

    // the test key over APB and a test-mode read over the bridge
    apb_and_bridge(1'b1, TEST_CTRL_OFFSET, TEST_KEY, 1'b0, RAW_ADDR_OFFSET, 32'd0, apb_rdata,
                   apb_error, bridge_rdata, bridge_error, waited);
    check(!apb_error && !bridge_error, "test-mode read after the key refused");
    test_off();
    write_reg(CFG_PV_OFFSET_OFFSET, CFG_PV_OFFSET_RESET);
  endtask

  // back-to-back APB reads with bridge requests arriving at random cycles
  task automatic test_bridge_stream();
    int          takes_before;
    logic [31:0] values       [$];
    logic [11:0] addrs        [$];
    logic [31:0] data;
    logic        error;
    int          waited;
    int          requests;

    write_reg(CFG_HV_TIMEOUT_OFFSET, 32'h0000_1234);
    for (int index = 0; index < 400; index++) begin
      addrs.push_back(index % 3 == 0 ? ID_OFFSET : CFG_HV_TIMEOUT_OFFSET);
    end
    takes_before = bridge_takes;
    requests = 0;
    bridge_longest_wait = 0;
    fork
      read_back_to_back(addrs, values);
      begin
        repeat (60) begin
          wait_cycles($urandom_range(0, 10));
          requests++;
          case ($urandom_range(
              0, 2
          ))
            0: begin
              bridge_access(1'b1, ID_OFFSET, $urandom, data, error, waited);
              check(error === 1'b1, "bridge write of ID not refused in the stream");
            end
            1: begin
              bridge_access(1'b0, CFG_HV_TIMEOUT_OFFSET, '0, data, error, waited);
              check(!error && data === 32'h0000_1234, "bridge read wrong in the stream");
            end
            default: begin
              bridge_access(1'b0, 12'h0F0, '0, data, error, waited);
              check(error === 1'b1 && data === 32'h0, "unmapped bridge read in the stream");
            end
          endcase
        end
      end
    join
    foreach (values[index]) begin
      check(values[index] === (index % 3 == 0 ? ID_RESET : 32'h0000_1234), $sformatf(
            "APB read %0d of the stream returned 0x%08h", index, values[index]));
    end
    check(bridge_takes == takes_before + requests, $sformatf(
          "%0d bridge requests, %0d taken", requests, bridge_takes - takes_before));
    check(bridge_longest_wait <= 2, $sformatf(
          "bridge request waited %0d cycles beside APB", bridge_longest_wait));
    write_reg(CFG_HV_TIMEOUT_OFFSET, CFG_HV_TIMEOUT_RESET);
  endtask

  task automatic test_bridge_log();
    logic [31:0] apb_rdata;
    logic [31:0] bridge_rdata;
    logic        apb_error;
    logic        bridge_error;
    int          waited;
    int          entry;

    randomize_scan_results(41);
    run_scan(0, 19, SCAN_OK, 1'b0);
    write_reg(IRQ_RAW_OFFSET, '1);
    for (int index = 0; index < SCAN_LOG; index++) begin
      bridge_expect(log_reg(index, 1'b0), log_word(index, 1'b0));
      bridge_expect(log_reg(index, 1'b1), log_word(index, 1'b1));
    end

    // APB log read in the setup cycle and a bridge log read in the next
    for (int trial = 0; trial < 24; trial++) begin
      entry = $urandom_range(0, SCAN_LOG - 1);
      apb_and_bridge(1'b0, log_reg(entry, trial[0]), '0, 1'b0, log_reg(40 - entry / 2, !trial[0]),
                     '0, apb_rdata, apb_error, bridge_rdata, bridge_error, waited);
      check(!apb_error && apb_rdata === log_word(entry, trial[0]), $sformatf(
            "APB log word %0d beside a bridge log read: 0x%08h", entry, apb_rdata));
      check(!bridge_error && bridge_rdata === log_word(40 - entry / 2, !trial[0]), $sformatf(
            "bridge log word %0d beside an APB log read: 0x%08h", 40 - entry / 2, bridge_rdata));
      check(waited == 2, "bridge log read not taken in the second APB access cycle");
    end

    // a bridge log read next to an APB read of a plain register
    for (int trial = 0; trial < 8; trial++) begin
      apb_and_bridge(1'b0, ID_OFFSET, '0, 1'b0, log_reg(trial, 1'b0), '0, apb_rdata, apb_error,
                     bridge_rdata, bridge_error, waited);
      check(apb_rdata === ID_RESET, $sformatf("ID read 0x%08h beside a bridge log read", apb_rdata
            ));
      check(bridge_rdata === log_word(trial, 1'b0), "bridge log word beside an ID read");
    end
  endtask

  // request held through a reset is registered in the first cycle after it
  // and taken in the second
  task automatic test_bridge_reset();
    logic [31:0] data;
    rst_n = 1'b0;
    wait_cycles(1);
    bridge.req_valid = 1'b1;
    bridge.req_write = 1'b0;
    bridge.req_addr  = ID_OFFSET[11:2];
    repeat (3) begin
      @(negedge clk);
      check(bridge.req_ready === 1'b0, "bridge request taken in reset");
      check(bridge.rsp_valid === 1'b0, "bridge response in reset");
    end
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    @(negedge clk);
    check(bridge.req_ready === 1'b0, "bridge request taken unregistered after reset");
    @(negedge clk);
    check(bridge.req_ready === 1'b1, "bridge request not taken in the second cycle after reset");
    @(posedge clk);
    #0.1;
    bridge.req_valid = 1'b0;
    @(negedge clk);
    check(bridge.rsp_valid === 1'b1 && bridge.rsp_rdata === ID_RESET && !bridge.rsp_error,
          "bridge response to the first request after reset");
    bridge_expect(STATUS_OFFSET, 32'h0, STATUS_TEST_MODE_MASK | STATUS_TEST_LOCK_MASK);

    // the lock holds for the bridge too
    bridge_write(TEST_LOCK_OFFSET, 32'h1);
    bridge_write(TEST_CTRL_OFFSET, TEST_KEY, 1'b1);
    bridge_read(RAW_STATUS_OFFSET, data, 1'b1);
    expect_reg(STATUS_OFFSET, STATUS_TEST_LOCK_MASK, STATUS_TEST_MODE_MASK | STATUS_TEST_LOCK_MASK);
    reset_dut(3);
  endtask

  // ---------------------------------------------------------------------------
  // Host settle errors
  // ---------------------------------------------------------------------------
  task automatic pulse_settle(input logic [HADDR_W-1:0] addr);
    @(posedge clk);
    #0.1;
    log_settle      = 1'b1;
    log_settle_addr = addr;
    @(posedge clk);
    #0.1;
    log_settle = 1'b0;
  endtask

  task automatic test_settle_log();
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, IRQ_EN_HOST_SETTLE_MASK);
    check(irq === 1'b0, "irq high before a settle error");
    pulse_settle(22'h20_1230);
    pulse_settle(22'h01_7FF0);
    pulse_settle(22'h3F_0000);
    expect_reg(SETTLE_ERR_COUNT_OFFSET, 32'd3);
    expect_reg(SETTLE_ERR_ADDR_OFFSET, 32'h3F_0000);
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_HOST_SETTLE_MASK);
    check(irq === 1'b1, "irq low after a settle error");
    write_reg(SETTLE_ERR_ADDR_OFFSET, 32'h0, 1'b1);
    bridge_expect(SETTLE_ERR_COUNT_OFFSET, 32'd3);
    bridge_write(SETTLE_ERR_COUNT_OFFSET, 32'h0);
    expect_reg(SETTLE_ERR_COUNT_OFFSET, 32'd0);
    expect_reg(SETTLE_ERR_ADDR_OFFSET, 32'h3F_0000);
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_HOST_SETTLE_MASK);
    check(irq === 1'b0, "irq high after the settle clear");

    // saturation, a strobe-less write, and a clear beside an event
    @(posedge clk);
    #0.1;
    log_settle      = 1'b1;
    log_settle_addr = 22'h15_5550;
    wait_cycles(66_000);
    #0.1;
    log_settle = 1'b0;
    expect_reg(SETTLE_ERR_COUNT_OFFSET, 32'hFFFF);
    write_reg(SETTLE_ERR_COUNT_OFFSET, 32'h0, 1'b0, 4'b0000);
    expect_reg(SETTLE_ERR_COUNT_OFFSET, 32'hFFFF);
    fork
      write_reg(SETTLE_ERR_COUNT_OFFSET, 32'h0);
      begin
        @(posedge clk);
        @(posedge clk);
        #0.1;
        log_settle = 1'b1;
        @(posedge clk);
        #0.1;
        log_settle = 1'b0;
      end
    join
    expect_reg(SETTLE_ERR_COUNT_OFFSET, 32'd1);
    write_reg(SETTLE_ERR_COUNT_OFFSET, 32'h0);
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Record table check
  // ---------------------------------------------------------------------------
  // acceptance of a spare table, written from the record format
  function automatic logic table_acceptable(input spare_table_t table_value);
    for (int first = 0; first < SPARES; first++) begin
      for (int second = 0; second < SPARES; second++) begin
        if (first != second && table_value[first].state inside {SPARE_MAPPED, SPARE_HOME} &&
            table_value[second].state inside {SPARE_MAPPED, SPARE_HOME} &&
            table_value[first].lsect == table_value[second].lsect)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // random table that often holds a duplicate or a bad spare
  function automatic spare_table_t random_table();
    spare_table_t table_value;
    for (int spare = 0; spare < SPARES; spare++) begin
      table_value[spare].state =
          spare_state_e'($urandom_range(0, 15) == 0 ? 3 : $urandom_range(0, 2));
      table_value[spare].lsect = 8'($urandom_range(0, 11) * 23);
    end
    return table_value;
  endfunction

  task automatic write_table(input int bank, input spare_table_t table_value);
    for (int spare = 0; spare < SPARES; spare++) begin
      write_reg(rec_reg(REC_TABLE_OFFSET, bank) + 12'(4 * spare), {
                22'd0, table_value[spare].state, table_value[spare].lsect});
    end
  endtask

  task automatic wait_record_done(input int bank);
    logic [31:0] data;
    for (int poll = 0; poll < 50; poll++) begin
      read_reg(rec_reg(REC_STATUS_OFFSET, bank), data);
      if (data & REC_STATUS_DONE_MASK) return;
    end
    check(1'b0, $sformatf("record write of bank %0d never ended", bank));
  endtask

  task automatic test_record_table_check();
    spare_table_t        table_value;
    logic                expect_ok;
    int                  count_before;
    int                  accepted;
    int                  refused;
    logic                over_bridge;
    logic         [31:0] apb_rdata;
    logic         [31:0] bridge_rdata;
    logic                apb_error;
    logic                bridge_error;
    int                  waited;

    test_on();
    rec_commit_value = '1;
    accepted = 0;
    refused = 0;
    for (int trial = 0; trial < 60; trial++) begin
      int bank;
      bank = trial % NUM_BANKS;
      table_value = random_table();
      expect_ok = table_acceptable(table_value);
      over_bridge = trial[1];
      write_table(bank, table_value);
      count_before = rec_commands[bank];
      if (over_bridge) begin
        bridge_write(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_START_MASK, !expect_ok);
      end else begin
        write_reg(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_START_MASK, !expect_ok);
      end
      if (expect_ok) begin
        accepted++;
        wait_record_done(bank);
        check(rec_commands[bank] == count_before + 1 && seen_table[bank] == table_value,
              "accepted table not written once");
      end else begin
        refused++;
        wait_cycles(REC_CYCLES + 2);
        check(rec_commands[bank] == count_before, "refused table written");
      end
    end
    check(accepted >= 10 && refused >= 10, $sformatf(
          "table trials unbalanced: %0d accepted, %0d refused", accepted, refused));

    // a start in the cycle after the last table write sees that write
    for (int trial = 0; trial < 4; trial++) begin
      table_value = '0;
      for (int spare = 0; spare < SPARES; spare++) begin
        table_value[spare] = '{state: SPARE_MAPPED, lsect: 8'(spare * 3 + 1)};
      end
      write_table(1, table_value);
      table_value[5].state = trial[0] ? SPARE_HOME : SPARE_MAPPED;
      table_value[5].lsect = 8'(trial[1] ? 1 : 16);
      count_before = rec_commands[1];
      expect_ok = table_acceptable(table_value);
      apb_and_bridge(1'b1, rec_reg(REC_TABLE_OFFSET, 1) + 12'd20, {
                     22'd0, table_value[5].state, table_value[5].lsect}, 1'b1, rec_reg(
                     REC_CTRL_OFFSET, 1), REC_CTRL_START_MASK, apb_rdata, apb_error, bridge_rdata,
                     bridge_error, waited);
      check(!apb_error && waited == 2, "table write beside the start");
      check(bridge_error === !expect_ok, $sformatf(
            "start after a table write: rsp_error %b, table acceptable %b", bridge_error, expect_ok
            ));
      if (expect_ok) wait_record_done(1);
      else wait_cycles(REC_CYCLES + 2);
      check(rec_commands[1] == count_before + 32'(expect_ok), "start after a table write");
    end

    // retired spares may share a sector with a mapped one
    table_value = '0;
    table_value[0] = '{state: SPARE_MAPPED, lsect: 8'd9};
    table_value[1] = '{state: SPARE_RETIRED, lsect: 8'd9};
    table_value[2] = '{state: SPARE_FREE, lsect: 8'd9};
    write_table(0, table_value);
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK);
    wait_record_done(0);
    write_table(0, '0);
    write_table(1, '0);
    rec_commit_value = '0;
    test_off();
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  // ---------------------------------------------------------------------------
  // Temperature trim
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] trim_table_reg(input int bank, input int band);
    return TRIM_TABLE_OFFSET + 12'(4 * (8 * bank + band));
  endfunction

  function automatic logic [31:0] trim_entry_word(input trim_entry_t entry);
    logic [31:0] word;
    word = '0;
    word[TRIM_TABLE_BOUND_LSB+:8] = entry.bound;
    word[TRIM_TABLE_READ_LSB+:5]  = entry.read;
    word[TRIM_TABLE_PV_LSB+:5]    = entry.pv;
    word[TRIM_TABLE_EV_LSB+:5]    = entry.ev;
    return word;
  endfunction

  function automatic trim_entry_t trim_word_entry(input logic [31:0] word);
    trim_entry_t entry;
    entry.bound = word[TRIM_TABLE_BOUND_LSB+:8];
    entry.read  = word[TRIM_TABLE_READ_LSB+:5];
    entry.pv    = word[TRIM_TABLE_PV_LSB+:5];
    entry.ev    = word[TRIM_TABLE_EV_LSB+:5];
    return entry;
  endfunction

  function automatic logic [31:0] byte_merge(input logic [31:0] old, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int lane = 0; lane < 4; lane++) if (strb[lane]) result[8*lane+:8] = data[8*lane+:8];
    return result;
  endfunction

  // Table rules: rising bounds 0 to 6, and with NOMINAL_REF 128, PV_OFFSET 16
  // and EV_OFFSET 16 every band keeps 2 <= nominal <= 254, pv >= nominal + 1
  // and ev <= nominal - 2 without a clamp.
  function automatic logic trim_table_acceptable(input trim_table_t table_value);
    int nominal;
    int pv;
    int ev;
    for (int band = 0; band < 6; band++) begin
      if (table_value[band].bound >= table_value[band+1].bound) return 1'b0;
    end
    for (int band = 0; band < 8; band++) begin
      nominal = 128 + int'(table_value[band].read);
      pv = 144 + int'(table_value[band].pv);
      ev = 112 + int'(table_value[band].ev);
      if (nominal < 2 || nominal > 254 || pv < nominal + 1 || ev > nominal - 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Good tables keep the rules by construction, the others break them often.
  function automatic trim_table_t random_trim_table(input logic make_good);
    trim_table_t table_value;
    int          bound;
    int          read;
    int          pv;
    int          ev;
    bound = $urandom_range(0, 40);
    for (int band = 0; band < 8; band++) begin
      table_value[band].bound = 8'(bound);
      bound += make_good ? $urandom_range(1, 30) : $urandom_range(0, 30);
      if (make_good) begin
        read = $urandom_range(0, 31) - 16;
        pv   = read - $urandom_range(0, 15);
        ev   = read + $urandom_range(0, 14);
        if (pv < -16) pv = -16;
        if (ev > 15) ev = 15;
        table_value[band].read = trim_t'(read);
        table_value[band].pv   = trim_t'(pv);
        table_value[band].ev   = trim_t'(ev);
      end else begin
        table_value[band].read = trim_t'($urandom_range(0, 31));
        table_value[band].pv   = trim_t'($urandom_range(0, 31));
        table_value[band].ev   = trim_t'($urandom_range(0, 31));
      end
    end
    return table_value;
  endfunction

  task automatic write_trim_table(input int bank, input trim_table_t table_value);
    for (int band = 0; band < 8; band++) begin
      write_reg(trim_table_reg(bank, band), trim_entry_word(table_value[band]));
    end
  endtask

  task automatic trim_boot(input logic [NUM_BANKS-1:0] valid, input trim_table_t table_0,
                           input trim_table_t table_1);
    trim_boot_valid    = valid;
    trim_boot_table[0] = table_0;
    trim_boot_table[1] = table_1;
    trim_boot_load     = 1'b1;
    wait_cycles(1);
    trim_boot_load = 1'b0;
  endtask

  task automatic test_trim_settings();
    logic [31:0] data;
    int          writes_before;
    int          clears_before;
    writes_before = trim_writes;
    clears_before = trim_clears;
    reset_dut(3);
    wait_cycles(1);
    check(
        trim_enable_next === 1'b1 && trim.hyst === 8'd2 && trim.dwell === 16'd1024 &&
              trim.stale_limit === 20'd65536,
        "trim settings after reset differ from ENABLE 1, HYST 2, DWELL 1024, STALE 65536");
    check(trim.table_write === '0 && trim.clamp_clear === '0, "trim writes out of reset");

    // TRIM_CTRL reaches the trim unit in the cycle of the write
    for (int value = 0; value < 2; value++) begin
      check(trim_enable_next === logic'(1 - value), "next TRIM_ENABLE before the write");
      fork
        write_reg(TRIM_CTRL_OFFSET, 32'(value));
        begin
          @(posedge clk);
          @(posedge clk);
          #0.5;
          check(trim_enable_next === logic'(value), $sformatf(
                "next TRIM_ENABLE not %0d in the cycle of the TRIM_CTRL write", value));
        end
      join
      check(trim_enable_next === logic'(value), "next TRIM_ENABLE after the write");
      expect_reg(TRIM_CTRL_OFFSET, 32'(value));
    end
    write_reg(TRIM_CTRL_OFFSET, 32'h0, 1'b0, 4'b1110);
    expect_reg(TRIM_CTRL_OFFSET, 32'h1);
    check(trim_enable_next === 1'b1, "TRIM_CTRL write without its byte strobe took effect");

    // TRIM_HYST
    write_reg(TRIM_HYST_OFFSET, 32'hFFFF_FF07);
    expect_reg(TRIM_HYST_OFFSET, 32'h7);
    check(trim.hyst === 8'd7, "hyst not published");

    // TRIM_DWELL refuses a write that leaves it below 256
    write_reg(TRIM_DWELL_OFFSET, 32'd256);
    expect_reg(TRIM_DWELL_OFFSET, 32'd256);
    write_reg(TRIM_DWELL_OFFSET, 32'd255, 1'b1);
    expect_reg(TRIM_DWELL_OFFSET, 32'd256);
    write_reg(TRIM_DWELL_OFFSET, 32'h0000_FFFF);
    write_reg(TRIM_DWELL_OFFSET, 32'h0000_0000, 1'b0, 4'b0001);
    expect_reg(TRIM_DWELL_OFFSET, 32'h0000_FF00);
    write_reg(TRIM_DWELL_OFFSET, 32'h0000_0000, 1'b1, 4'b0010);
    expect_reg(TRIM_DWELL_OFFSET, 32'h0000_FF00);
    write_reg(TRIM_DWELL_OFFSET, 32'h0001_0000, 1'b1);
    write_reg(TRIM_DWELL_OFFSET, 32'hFFFF_FFFF, 1'b0, 4'b0000);
    expect_reg(TRIM_DWELL_OFFSET, 32'h0000_FF00);
    check(trim.dwell === 16'hFF00, "dwell not published or changed by a refused write");
    bridge_write(TRIM_DWELL_OFFSET, 32'd100, 1'b1);
    bridge_write(TRIM_DWELL_OFFSET, 32'd300);
    bridge_read(TRIM_DWELL_OFFSET, data);
    check(data === 32'd300, $sformatf("TRIM_DWELL over the bridge 0x%08h", data));

    // TRIM_STALE
    write_reg(TRIM_STALE_OFFSET, 32'd256);
    write_reg(TRIM_STALE_OFFSET, 32'd255, 1'b1);
    expect_reg(TRIM_STALE_OFFSET, 32'd256);
    write_reg(TRIM_STALE_OFFSET, 32'hFFFF_FFFF);
    expect_reg(TRIM_STALE_OFFSET, 32'h000F_FFFF);
    write_reg(TRIM_STALE_OFFSET, 32'h0010_0000, 1'b1);
    write_reg(TRIM_STALE_OFFSET, 32'h0000_0000, 1'b0, 4'b0100);
    write_reg(TRIM_STALE_OFFSET, 32'h0000_0000, 1'b1, 4'b0011);
    expect_reg(TRIM_STALE_OFFSET, 32'h0000_FFFF);
    check(trim.stale_limit === 20'h0FFFF, "stale_limit not published");
    bridge_write(TRIM_STALE_OFFSET, 32'h0000_00FF, 1'b1);
    expect_reg(TRIM_STALE_OFFSET, 32'h0000_FFFF);

    write_reg(TRIM_HYST_OFFSET, cbr_regs_pkg::TRIM_HYST_RESET);
    write_reg(TRIM_DWELL_OFFSET, cbr_regs_pkg::TRIM_DWELL_RESET);
    write_reg(TRIM_STALE_OFFSET, cbr_regs_pkg::TRIM_STALE_RESET);
    check(trim_writes == writes_before && trim_clears == clears_before,
          "settings writes reached the table or flags");
  endtask

  task automatic test_trim_state_reads();
    logic [31:0] expected;
    for (int trial = 0; trial < 20; trial++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        trim_band_value[bank]  = BAND_W'($urandom);
        trim_codes_value[bank] = 33'({$urandom, $urandom});
      end
      trim_active_value = 2'($urandom);
      trim_stale_value  = 1'($urandom);
      trim_seen_value   = 1'($urandom);
      trim_sample_value = 8'($urandom);
      trim_boot(2'($urandom), random_trim_table(1'b1), random_trim_table(1'b0));
      expected = (32'(trim_band_value[0]) << TRIM_STATUS_BAND0_LSB) |
          (32'(trim_band_value[1]) << TRIM_STATUS_BAND1_LSB) |
          (32'(trim_boot_valid) << TRIM_STATUS_TABLE_LSB) |
          (32'(trim_active_value) << TRIM_STATUS_ACTIVE_LSB) |
          (32'(trim_stale_value) << TRIM_STATUS_STALE_LSB) |
          (32'(trim_seen_value) << TRIM_STATUS_SEEN_LSB);
      expect_reg(TRIM_STATUS_OFFSET, expected);
      expect_reg(TRIM_SAMPLE_OFFSET, 32'(trim_sample_value));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        expect_reg(TRIM_EFF_OFFSET + 12'(4 * bank),
                   (32'(trim_codes_value[bank].nominal) << TRIM_EFF_NOMINAL_LSB) |
                       (32'(trim_codes_value[bank].pv) << TRIM_EFF_PV_LSB) |
                       (32'(trim_codes_value[bank].ev) << TRIM_EFF_EV_LSB) |
                       (32'(trim_codes_value[bank].blank) << TRIM_EFF_BLANK_LSB));
        for (int band = 0; band < 8; band++) begin
          expect_reg(trim_table_reg(bank, band), trim_boot_valid[bank] ? trim_entry_word(
                     trim_boot_table[bank][band]) : 32'h0);
        end
      end
    end

    // read-only words refuse writes outside test mode too
    write_reg(TRIM_STATUS_OFFSET, 32'h0, 1'b1);
    write_reg(TRIM_SAMPLE_OFFSET, 32'h0, 1'b1);
    write_reg(TRIM_EFF_OFFSET + 12'd4, 32'h0, 1'b1);
    write_reg(12'hA1C, 32'h0, 1'b1);
    trim_band_value   = '0;
    trim_active_value = '0;
    trim_stale_value  = 1'b0;
    trim_seen_value   = 1'b0;
    trim_sample_value = '0;
    trim_boot('0, '0, '0);
  endtask

  task automatic test_trim_table();
    logic        [31:0] data;
    logic        [31:0] word;
    logic        [ 3:0] strb;
    trim_table_t        model         [NUM_BANKS];
    int                 writes_before;
    int                 bank;
    int                 band;

    // outside test mode the tables read and refuse writes
    for (int index = 0; index < 16; index++) begin
      expect_reg(TRIM_TABLE_OFFSET + 12'(4 * index), 32'h0);
    end
    writes_before = trim_writes;
    write_reg(trim_table_reg(1, 3), 32'h0102_0304, 1'b1);
    bridge_write(trim_table_reg(0, 0), 32'h0102_0304, 1'b1);
    wait_cycles(2);
    check(trim_writes == writes_before, "table write outside test mode reached the trim unit");
    check(trim_valid_value == '0 && trim_test_value == '0, "refused table write made a table");

    // a write in test mode reaches the trim unit merged with the table in use
    test_on();
    write_reg(trim_table_reg(1, 3), 32'hFF0B_1A37);
    check(
        trim_writes == writes_before + 1 && seen_trim_bank == 1'b1 && seen_trim_band == 3'd3 &&
              seen_trim_entry == trim_word_entry(
        32'hFF0B_1A37), "table write not passed as bank 1, band 3");
    expect_reg(trim_table_reg(1, 3), 32'h1F0B_1A37);
    check(trim_valid_value == 2'b10 && trim_test_value == 2'b10,
          "first test-mode write did not make the table in use");
    expect_reg(TRIM_STATUS_OFFSET,
               (32'b10 << TRIM_STATUS_TABLE_LSB) | (32'b10 << TRIM_STATUS_TEST_LSB),
               TRIM_STATUS_TABLE_MASK | TRIM_STATUS_TEST_MASK);
    write_reg(trim_table_reg(1, 3), 32'hFFFF_FFFF, 1'b0, 4'b0000);
    wait_cycles(2);
    check(trim_writes == writes_before + 1, "table write with no strobe reached the trim unit");

    // boot table, then partial writes over it
    trim_boot(2'b01, random_trim_table(1'b1), '0);
    model[0] = trim_boot_table[0];
    model[1] = '0;
    test_off();
    for (int index = 0; index < 8; index++) begin
      expect_reg(trim_table_reg(0, index), trim_entry_word(model[0][index]));
    end
    test_on();
    for (int trial = 0; trial < 60; trial++) begin
      bank = trial % 2;
      band = $urandom_range(0, 7);
      word = $urandom;
      strb = 4'($urandom);
      writes_before = trim_writes;
      if (trial % 5 == 4) begin
        bridge_write(trim_table_reg(bank, band), word);
        strb = 4'hF;
      end else begin
        write_reg(trim_table_reg(bank, band), word, 1'b0, strb);
      end
      wait_cycles(1);
      if (strb != 0) begin
        model[bank][band] =
            trim_word_entry(byte_merge(trim_entry_word(model[bank][band]), word, strb));
        check(
            trim_writes == writes_before + 1 && seen_trim_bank == BANK_W'(bank) &&
                  seen_trim_band == BAND_W'(band) && seen_trim_entry == model[bank][band],
            $sformatf(
            "table write %0d, bank %0d band %0d strobes %b: entry %h, expected %h",
            trial,
            bank,
            band,
            strb,
            seen_trim_entry,
            model[bank][band]
            ));
      end else begin
        check(trim_writes == writes_before, "table write with no strobe reached the trim unit");
      end
      read_reg(trim_table_reg(bank, band), data);
      check(data === trim_entry_word(model[bank][band]), $sformatf(
            "table read bank %0d band %0d 0x%08h", bank, band, data));
    end

    // the lock turns test mode off, and table writes are refused again
    writes_before = trim_writes;
    write_reg(TEST_LOCK_OFFSET, 32'h1);
    write_reg(trim_table_reg(0, 7), 32'h0, 1'b1);
    wait_cycles(2);
    check(trim_writes == writes_before, "table write while locked reached the trim unit");
    reset_dut(3);
  endtask

  task automatic test_trim_flags_irq();
    int clears_before;

    // sticky flags read from the trim unit, cleared by writing 1
    trim_clamp_set = 2'b11;
    wait_cycles(1);
    trim_clamp_set = 2'b00;
    expect_reg(TRIM_FLAGS_OFFSET, 32'h3);
    clears_before = trim_clears;
    write_reg(TRIM_FLAGS_OFFSET, 32'h1, 1'b0, 4'b0000);
    write_reg(TRIM_FLAGS_OFFSET, 32'hFFFF_FFFC);
    wait_cycles(1);
    check(trim_clears == clears_before, "clamp clear without a 1 in CLAMP");
    write_reg(TRIM_FLAGS_OFFSET, 32'hFFFF_FF01, 1'b0, 4'b0001);
    wait_cycles(1);
    check(trim_clears == clears_before + 1 && seen_trim_clear == 2'b01, "clamp clear of bank 0");
    expect_reg(TRIM_FLAGS_OFFSET, 32'h2);

    // a clamp in the cycle of the clear keeps the flag, so the clear must
    // come in the cycle of the write
    trim_clamp_set = 2'b01;
    wait_cycles(1);
    trim_clamp_set = 2'b00;
    fork
      write_reg(TRIM_FLAGS_OFFSET, 32'h3);
      begin
        @(posedge clk);
        @(posedge clk);
        #0.1;
        trim_clamp_set = 2'b10;
        @(posedge clk);
        #0.1;
        trim_clamp_set = 2'b00;
      end
    join
    expect_reg(TRIM_FLAGS_OFFSET, 32'h2);
    check(seen_trim_clear == 2'b11, "clamp clear of both banks");
    write_reg(TRIM_FLAGS_OFFSET, 32'h2);
    expect_reg(TRIM_FLAGS_OFFSET, 32'h0);

    // interrupt bits 12 and 13
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, IRQ_EN_TRIM_STALE_MASK | IRQ_EN_TRIM_CLAMP_MASK);
    check(irq === 1'b0, "irq high before a trim event");
    trim_stale_pulse = 1'b1;
    wait_cycles(1);
    trim_stale_pulse = 1'b0;
    wait_cycles(1);
    check(irq === 1'b1, "irq low after the stale event");
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_TRIM_STALE_MASK);
    expect_reg(IRQ_STATUS_OFFSET, IRQ_STATUS_TRIM_STALE_MASK);
    trim_clamp_pulse = 1'b1;
    wait_cycles(1);
    trim_clamp_pulse = 1'b0;
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_TRIM_STALE_MASK | IRQ_RAW_TRIM_CLAMP_MASK);
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_TRIM_STALE_MASK);
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_TRIM_CLAMP_MASK);
    fork
      write_reg(IRQ_RAW_OFFSET, IRQ_RAW_TRIM_CLAMP_MASK | IRQ_RAW_TRIM_STALE_MASK);
      begin
        @(posedge clk);
        @(posedge clk);
        #0.1;
        trim_clamp_pulse = 1'b1;
        @(posedge clk);
        #0.1;
        trim_clamp_pulse = 1'b0;
      end
    join
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_TRIM_CLAMP_MASK);
    check(irq === 1'b1, "trim clamp event lost in the cycle of its clear");
    write_reg(IRQ_RAW_OFFSET, '1);
    write_reg(IRQ_EN_OFFSET, 32'h0);
    check(irq === 1'b0, "irq high after the trim events were cleared");
  endtask

  task automatic test_store();
    trim_table_t        table_value;
    logic               expect_ok;
    int                 count_before;
    int                 accepted;
    int                 refused;
    logic        [31:0] data;

    rec_commit_value = '1;

    // outside test mode REC_CTRL is refused
    trim_boot(2'b11, random_trim_table(1'b1), random_trim_table(1'b1));
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK, 1'b1);
    test_on();

    // no table in use
    trim_boot(2'b00, '0, '0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      count_before = rec_commands[bank];
      write_reg(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_STORE_MASK, 1'b1);
      wait_cycles(REC_CYCLES + 2);
      check(rec_commands[bank] == count_before, "store without a table issued");
    end

    // tables written in test mode, good and bad
    accepted = 0;
    refused  = 0;
    for (int trial = 0; trial < 40; trial++) begin
      int bank;
      bank = trial % NUM_BANKS;
      table_value = random_trim_table(trial % 3 != 2);
      expect_ok = trim_table_acceptable(table_value);
      write_trim_table(bank, table_value);
      count_before = rec_commands[bank];
      if (trial[2]) bridge_write(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_STORE_MASK, !expect_ok);
      else write_reg(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_STORE_MASK, !expect_ok);
      if (expect_ok) begin
        accepted++;
        wait_record_done(bank);
        check(rec_commands[bank] == count_before + 1 && seen_store[bank] === 1'b1,
              "accepted store not issued once as a store");
        expect_reg(rec_reg(REC_STATUS_OFFSET, bank),
                   REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK);
      end else begin
        refused++;
        wait_cycles(REC_CYCLES + 2);
        check(rec_commands[bank] == count_before, "store of a table that breaks the rules issued");
      end
    end
    check(accepted >= 8 && refused >= 8, $sformatf(
          "store trials unbalanced: %0d accepted, %0d refused", accepted, refused));
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_DONE_MASK,
               IRQ_RAW_RECORD_DONE_MASK | IRQ_RAW_RECORD_ERROR_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);

    // a boot table is stored, and the spare table check does not apply
    table_value = random_trim_table(1'b1);
    while (!trim_table_acceptable(table_value)) table_value = random_trim_table(1'b1);
    trim_boot(2'b11, table_value, table_value);
    write_reg(rec_reg(REC_TABLE_OFFSET, 1), 32'h300);
    count_before = rec_commands[1];
    write_reg(rec_reg(REC_CTRL_OFFSET, 1), REC_CTRL_STORE_MASK);
    wait_record_done(1);
    check(rec_commands[1] == count_before + 1 && seen_store[1] === 1'b1, "boot table not stored");
    write_reg(rec_reg(REC_TABLE_OFFSET, 1), 32'h0);

    // both starts at once, busy store, bank not ready, slot busy
    count_before = rec_commands[0];
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK | REC_CTRL_START_MASK, 1'b1);
    rec_hold_busy[0] = 1'b1;
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK, 1'b1);
    rec_hold_busy[0]   = 1'b0;
    rec_ready_value[0] = 1'b0;
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK, 1'b1);
    rec_ready_value[0] = 1'b1;
    wait_cycles(REC_CYCLES + 2);
    check(rec_commands[0] == count_before, "refused store issued");
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK);
    read_reg(rec_reg(REC_STATUS_OFFSET, 0), data);
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK, 1'b1);
    check(data[REC_STATUS_BUSY_LSB] === 1'b1, "REC_STATUS.BUSY low during a store");
    wait_record_done(0);
    check(rec_commands[0] == count_before + 1, "store beside a running one not refused");

    // a record write after a store is no store, and a failed store ends in error
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK);
    wait_record_done(0);
    check(seen_store[0] === 1'b0, "record write issued as a store");
    rec_commit_value[0] = 1'b0;
    write_reg(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_STORE_MASK);
    wait_record_done(0);
    expect_reg(rec_reg(REC_STATUS_OFFSET, 0), REC_STATUS_DONE_MASK | REC_STATUS_ERROR_MASK);
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_DONE_MASK | IRQ_RAW_RECORD_ERROR_MASK,
               IRQ_RAW_RECORD_DONE_MASK | IRQ_RAW_RECORD_ERROR_MASK);
    write_reg(IRQ_RAW_OFFSET, '1);
    rec_commit_value = '0;

    // active information sector
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      rec_active_value[bank] = 1'b1;
      expect_reg(rec_reg(REC_STATE_OFFSET, bank), REC_STATE_ACTIVE_MASK, REC_STATE_ACTIVE_MASK);
      rec_active_value[bank] = 1'b0;
      expect_reg(rec_reg(REC_STATE_OFFSET, bank), 32'h0, REC_STATE_ACTIVE_MASK);
    end
    test_off();
    trim_boot('0, '0, '0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Held results of a register scan
  // ---------------------------------------------------------------------------
  localparam logic [31:0] PATROL_ON = PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK;
  localparam logic [31:0] HELD_STATE = PATROL_STATUS_HELD_MASK | PATROL_STATUS_ACTIVE_MASK |
      PATROL_STATUS_SCANNING_MASK;

  // results of the bench engine for a register scan of bank 0
  task automatic expect_held_results(input int sect, input scan_status_e status, input logic done,
                                     input string tag);
    logic [31:0] data;
    read_reg(BIST_STATUS_OFFSET, data);
    check((data & ~BIST_STATUS_BUSY_MASK) === scan_status_word(
          done, 1'b0, status, scan_log_count_value, sect ^ 255), $sformatf(
          "%s: BIST_STATUS 0x%08h", tag, data));
    expect_reg(BIST_NOMINAL_FP_OFFSET, 32'(nominal_fp_value));
    expect_reg(log_reg(2, 1'b0), log_word(2, 1'b0));
    expect_reg(log_reg(2, 1'b1), log_word(2, 1'b1));
  endtask

  // Waits until the bench engine ends its scan at the next edge, so that a
  // write called next has its setup phase in the cycle of the scan end.
  // The write edge of a transfer started here falls in the last cycle of the
  // scan, two edges on.
  task automatic wait_scan_last_cycle();
    for (int cycle = 0; cycle < 2 * SCAN_CYCLES; cycle++) begin
      if (scan_running === 1'b1 && scan_left == 2) return;
      wait_cycles(1);
    end
    check(1'b0, "scan end not reached");
  endtask

  task automatic wait_engine_idle();
    for (int cycle = 0; cycle < 4 * SCAN_CYCLES; cycle++) begin
      if (scan_running !== 1'b1 && !bist.cmd_valid) return;
      wait_cycles(1);
    end
    check(1'b0, "scan engine not idle");
  endtask

  task automatic test_scan_hold();
    int count_before;

    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_reg(pe_reg(PE_CAND_OFFSET, bank), PE_CAND_VALID_MASK);
    end
    write_reg(PATROL_RANGE_OFFSET,
              (32'd200 << PATROL_RANGE_FIRST_LSB) | (32'd201 << PATROL_RANGE_LAST_LSB));
    write_reg(PATROL_RANGE_OFFSET + 12'(PATROL_RANGE_STEP),
              (32'd1 << PATROL_RANGE_FIRST_LSB) | (32'd0 << PATROL_RANGE_LAST_LSB));
    write_reg(IRQ_RAW_OFFSET, '1);

    // an uncorrectable register scan of sector 200 makes it a candidate
    randomize_scan_results(9);
    run_scan(0, 200, SCAN_UNCORRECTABLE, 1'b0);
    expect_reg(pe_reg(PE_CAND_OFFSET, 0), PE_CAND_VALID_MASK | 32'd200,
               PE_CAND_VALID_MASK | PE_CAND_LSECT_MASK);

    // held: the candidate is skipped, sector 201 waits for the release
    count_before = scan_commands;
    write_reg(PATROL_CTRL_OFFSET, PATROL_ON);
    wait_cycles(3 * SCAN_CYCLES);
    check(scan_commands == count_before, "patrol scan while the results are held");
    expect_reg(PATROL_STATUS_OFFSET, PATROL_STATUS_HELD_MASK | PATROL_STATUS_ACTIVE_MASK | 32'd201,
               HELD_STATE | PATROL_STATUS_SECT_MASK);
    expect_held_results(200, SCAN_UNCORRECTABLE, 1'b1, "held");

    // a write without the strobe of DONE releases nothing
    write_reg(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, 1'b0, 4'b1110);
    wait_cycles(8);
    check(scan_commands == count_before, "patrol scan after a write without the DONE strobe");
    expect_reg(PATROL_STATUS_OFFSET, HELD_STATE & ~PATROL_STATUS_SCANNING_MASK, HELD_STATE);

    // release through IRQ_RAW.SCAN_DONE, DONE stays set
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK);
    wait_cycles(6);
    check(scan_commands == count_before + 1, "no patrol scan within 8 cycles of the release");
    check(seen_scan_sect == 9'd201 && !seen_scan_phys, "patrol scan not of sector 201");
    expect_reg(PATROL_STATUS_OFFSET, PATROL_STATUS_ACTIVE_MASK | PATROL_STATUS_SCANNING_MASK,
               HELD_STATE);
    expect_reg(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK | BIST_STATUS_PATROL_MASK,
               BIST_STATUS_DONE_MASK | BIST_STATUS_PATROL_MASK);
    write_reg(PATROL_CTRL_OFFSET, 32'h0);
    wait_engine_idle();
    write_reg(pe_reg(PE_CAND_OFFSET, 0), PE_CAND_VALID_MASK);

    // DONE write in the cycle of the scan end: the end wins
    scan_cycles_value = SCAN_CYCLES;
    scan_status_value = SCAN_OK;
    scan_weak_value   = 1'b0;
    randomize_scan_results(12);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 200, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK);
    write_reg(PATROL_CTRL_OFFSET, PATROL_ON);
    wait_scan_last_cycle();
    count_before = scan_commands;
    write_reg(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK);
    wait_cycles(3 * SCAN_CYCLES);
    check(scan_commands == count_before, "patrol scan after a release in the cycle of the end");
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK, IRQ_RAW_SCAN_DONE_MASK);
    expect_reg(PATROL_STATUS_OFFSET, HELD_STATE & ~PATROL_STATUS_SCANNING_MASK, HELD_STATE);
    expect_held_results(200, SCAN_OK, 1'b1, "end with a DONE write");

    // a register start releases, and a SCAN_DONE write at its end holds again
    randomize_scan_results(5);
    write_reg(BIST_CTRL_OFFSET, scan_ctrl(0, 60, 0, BIST_CTRL_VOTES_ONE) | BIST_CTRL_START_MASK);
    expect_reg(BIST_STATUS_OFFSET, BIST_STATUS_BUSY_MASK,
               BIST_STATUS_BUSY_MASK | BIST_STATUS_DONE_MASK);
    wait_scan_last_cycle();
    count_before = scan_commands;
    write_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK);
    wait_cycles(3 * SCAN_CYCLES);
    check(scan_commands == count_before, "patrol scan after a SCAN_DONE write at the end");
    expect_reg(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK, IRQ_RAW_SCAN_DONE_MASK);
    expect_reg(PATROL_STATUS_OFFSET, HELD_STATE & ~PATROL_STATUS_SCANNING_MASK, HELD_STATE);
    expect_held_results(60, SCAN_OK, 1'b1, "end with a SCAN_DONE write");

    // release through BIST_STATUS.DONE
    write_reg(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK);
    wait_cycles(6);
    check(scan_commands == count_before + 1, "no patrol scan within 8 cycles of the DONE write");
    expect_reg(BIST_STATUS_OFFSET, BIST_STATUS_PATROL_MASK,
               BIST_STATUS_DONE_MASK | BIST_STATUS_PATROL_MASK);
    expect_reg(PATROL_STATUS_OFFSET, PATROL_STATUS_ACTIVE_MASK | PATROL_STATUS_SCANNING_MASK,
               HELD_STATE);

    write_reg(PATROL_CTRL_OFFSET, 32'h0);
    wait_engine_idle();
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  localparam logic [31:0] PATROL_RETRY_ON = PATROL_ON | (32'd2 << PATROL_CTRL_RETRIES_LSB);
  localparam logic [31:0] PATROL_CURSOR_STATE = PATROL_STATUS_SECT_MASK |
      PATROL_STATUS_BANK_MASK | PATROL_STATUS_SCANNING_MASK | PATROL_STATUS_ACTIVE_MASK |
      PATROL_STATUS_RETRY_MASK;

  task automatic test_patrol_hold_retry();
    int count_before;

    write_reg(REPAIR_CFG_OFFSET, 32'h0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_reg(pe_reg(PE_CAND_OFFSET, bank), PE_CAND_VALID_MASK);
    end
    write_reg(PATROL_RANGE_OFFSET,
              (32'd40 << PATROL_RANGE_FIRST_LSB) | (32'd41 << PATROL_RANGE_LAST_LSB));
    write_reg(PATROL_RANGE_OFFSET + 12'(PATROL_RANGE_STEP),
              (32'd1 << PATROL_RANGE_FIRST_LSB) | (32'd0 << PATROL_RANGE_LAST_LSB));
    scan_cycles_value = SCAN_CYCLES;
    scan_status_value = SCAN_OK;
    scan_weak_value   = 1'b0;

    // held when the cursor moves onto it: skipped
    repair_hold_busy  = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 40, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_cycles(3);
    check(repair_running === 1'b1 && repair.hold[0] === 1'b1, "relocation of sector 40 not held");
    count_before = scan_commands;
    write_reg(PATROL_CTRL_OFFSET, PATROL_RETRY_ON);
    wait_cycles(8);
    check(scan_commands == count_before + 1 && seen_scan_sect == 9'd41 && !seen_scan_phys,
          "held sector 40 not skipped");
    write_reg(PATROL_CTRL_OFFSET, 32'h0);
    wait_engine_idle();
    repair_hold_busy = 1'b0;
    wait_repair_done();

    // held during its scan: the aborted scan waits for the release, then retries counted
    write_reg(PATROL_RANGE_OFFSET,
              (32'd30 << PATROL_RANGE_FIRST_LSB) | (32'd30 << PATROL_RANGE_LAST_LSB));
    scan_cycles_value = 3 * SCAN_CYCLES;
    scan_status_value = SCAN_ABORTED;
    count_before = scan_commands;
    write_reg(PATROL_CTRL_OFFSET, PATROL_RETRY_ON);
    wait_cycles(8);
    check(scan_commands == count_before + 1 && scan_running === 1'b1 && seen_scan_sect == 9'd30,
          "patrol scan of sector 30 not running");
    repair_hold_busy = 1'b1;
    write_reg(REPAIR_CTRL_OFFSET, repair_ctrl(0, 30, REPAIR_COPY, 0) | REPAIR_CTRL_START_MASK);
    wait_cycles(3);
    check(repair_running === 1'b1 && repair.hold[0] === 1'b1, "relocation of sector 30 not held");
    wait_engine_idle();
    wait_cycles(5 * SCAN_CYCLES);
    check(scan_commands == count_before + 1, "patrol scan of sector 30 while held");
    expect_reg(PATROL_STATUS_OFFSET,
               PATROL_STATUS_ACTIVE_MASK | (32'd1 << PATROL_STATUS_RETRY_LSB) | 32'd30,
               PATROL_CURSOR_STATE);
    scan_status_value = SCAN_OK;
    repair_hold_busy  = 1'b0;
    wait_repair_done();
    wait_cycles(8);
    check(scan_commands == count_before + 2 && seen_scan_sect == 9'd30 && !seen_scan_phys,
          "no retry of sector 30 after the release");
    expect_reg(PATROL_STATUS_OFFSET,
               PATROL_STATUS_ACTIVE_MASK | PATROL_STATUS_SCANNING_MASK |
               (32'd1 << PATROL_STATUS_RETRY_LSB) | 32'd30,
               PATROL_CURSOR_STATE);

    write_reg(PATROL_CTRL_OFFSET, 32'h0);
    wait_engine_idle();
    write_reg(IRQ_RAW_OFFSET, '1);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // the patrol registers are checked once the patrol is built
    patrol_built = $test$plusargs("patrol");
    bridge_takes = 0;
    bridge_responses = 0;
    bridge_longest_wait = 0;

    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cam_on = 1'b0;
    cam_bank = '0;
    cam_lsect = '0;
    cam_psect = '0;
    cam_act_valid = '0;
    cam_act_lsect = '0;
    log_corr = 1'b0;
    log_corr_addr = '0;
    log_uncorr = 1'b0;
    log_uncorr_addr = '0;
    log_uncorr_syndrome = '0;
    log_corr_bits = '0;
    log_uncorr_s3 = '0;
    log_settle = 1'b0;
    log_settle_addr = '0;
    bridge.req_valid = 1'b0;
    bridge.req_write = 1'b0;
    bridge.req_addr = '0;
    bridge.req_wdata = '0;
    engine_hold_busy = '0;
    engine_hold_ready = '0;
    repair_cycles_value = REPAIR_CYCLES;
    repair_hold_ready = 1'b0;
    repair_hold_busy = 1'b0;
    repair_commands = 0;
    repair_status_value = REPAIR_OK;
    repair_spare_value = '0;
    repair_retired_value = '0;
    repair_fail_line_value = '0;
    repair_source_value = '0;
    disturb_latency = 14;
    queue_valid_value = '0;
    queue_psect_value = '0;
    head_ok_value = '0;
    raw_voted_value = '0;
    raw_data_value = '0;
    raw_status_value = RSP_OK;
    raw_single_value = 1'b0;
    raw_double_value = 1'b0;
    raw_syndrome_value = '0;
    rec_ready_value = '1;
    rec_hold_busy = '0;
    rec_commit_value = '0;
    rec_error_flag = '0;
    rec_rewrite_value = '0;
    rec_active_value = '0;
    trim_boot_table = '0;
    trim_boot_valid = '0;
    trim_boot_load = 1'b0;
    trim_band_value = '0;
    trim_active_value = '0;
    trim_stale_value = 1'b0;
    trim_seen_value = 1'b0;
    trim_sample_value = '0;
    trim_clamp_set = '0;
    trim_stale_pulse = 1'b0;
    trim_clamp_pulse = 1'b0;
    trim_writes = 0;
    trim_clears = 0;
    trim_code_writes = '{0, 0};
    scan_cycles_value = SCAN_CYCLES;
    scan_hold_ready = 1'b0;
    scan_commands = 0;
    abort_pulses = 0;
    scan_status_value = SCAN_OK;
    scan_weak_value = 1'b0;
    randomize_scan_results(0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      engine_status[bank] = PE_OK;
      engine_pulses[bank] = '0;
      engine_commands[bank] = 0;
      raw_requests[bank] = 0;
      rec_commands[bank] = 0;
      mode_writes[bank] = 0;
      rec_use_value[bank] = MODE_SECDED;
      disturb_requests[bank] = 0;
      disturb_takes[bank] = 0;
      rec_table_value[bank] = '0;
      rec_seq_value[bank] = '0;
      rec_slot_value[bank] = '0;
      trim_codes_value[bank] = '{
          trimmed: 1'b0,
          nominal: 8'd128,
          pv: 8'd144,
          ev: 8'd112,
          blank: 8'd120
      };
    end

    reset_dut(4);
    test_reset_values();
    test_read_write();
    test_strobes();
    test_errors();
    test_lock();
    test_pe_commands();
    test_raw_read();
    test_record_write();
    test_rec_mode();
    test_ecc_and_interrupts();
    test_cam_view();
    test_scan_run();
    test_scan_refusals();
    test_scan_abort_and_candidate();
    test_repair_manual();
    test_repair_refusals();
    test_repair_bch();
    test_pe_start_capture();
    test_auto_repair();
    test_auto_repair_order();
    test_repair_hold();
    test_disturb_counter_read();
    test_disturb_queue_view();
    test_refresh_manual();
    test_refresh_issue();
    test_refresh_order();
    test_refresh_results();
    test_refresh_candidate();
    test_refresh_hold();
    test_bridge_alone();
    test_bridge_collide();
    test_bridge_stream();
    test_bridge_log();
    test_settle_log();
    test_record_table_check();
    test_trim_settings();
    test_trim_state_reads();
    test_trim_table();
    test_trim_flags_irq();
    test_store();
    test_bridge_reset();
    if (patrol_built) test_scan_hold();
    if (patrol_built) test_patrol_hold_retry();
    check(trim_code_writes[0] > 0 && trim_code_writes[1] > 0, $sformatf(
          "code register writes seen by the trim unit: APB %0d, bridge %0d",
          trim_code_writes[0],
          trim_code_writes[1]
          ));
    check(bridge_responses == bridge_takes, $sformatf(
          "%0d bridge takes, %0d responses", bridge_takes, bridge_responses));

    if (errors == 0) begin
      $display("PASS cbr_apb_regs_tb: %0d checks", checks);
    end else begin
      $display("FAIL cbr_apb_regs_tb: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not end in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
