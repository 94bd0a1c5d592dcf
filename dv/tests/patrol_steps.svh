// =============================================================================
// patrol_steps.svh : shared steps of the patrol tests
// =============================================================================

  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_scan_pkg::*;
  import cbr_ref_patrol_pkg::*;

  localparam int SCAN_TIMEOUT = 600_000;
  localparam int REPAIR_TIMEOUT = 2_000_000;

  cbr_patrol_ref patrol;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_refused(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " refused"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic int signed_field(input logic [31:0] value, input logic [31:0] mask,
                                      input int lsb);
    int raw;
    raw = field(value, mask, lsb);
    return raw >= (1 << (MARGIN_W - 1)) ? raw - (1 << MARGIN_W) : raw;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] scan_word(input int bank, input int sector);
    return BIST_CTRL_START_MASK | (32'(bank) << BIST_CTRL_BANK_LSB)
         | (32'(sector) << BIST_CTRL_SECT_LSB);
  endfunction

  // ---------------------------------------------------------------------------
  // Patrol control
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] patrol_word(input bit enable, input bit start_now);
    return (enable ? PATROL_CTRL_ENABLE_MASK : 32'd0)
         | (start_now ? PATROL_CTRL_START_NOW_MASK : 32'd0)
         | (32'(patrol.retries) << PATROL_CTRL_RETRIES_LSB)
         | (32'(patrol.votes == 5 ? VOTE_5 : patrol.votes == 3 ? VOTE_3 : VOTE_1)
            << PATROL_CTRL_VOTES_LSB);
  endfunction

  task automatic set_range(input int bank, input int first, input int last);
    reg_write(PATROL_RANGE_OFFSET + 12'(PATROL_RANGE_STEP * bank),
              (32'(last) << PATROL_RANGE_LAST_LSB) | (32'(first) << PATROL_RANGE_FIRST_LSB),
              $sformatf("PATROL_RANGE%0d", bank));
    patrol.set_range(bank, first, last);
  endtask

  task automatic patrol_on(input bit start_now);
    reg_write(PATROL_CTRL_OFFSET, patrol_word(1'b1, start_now), "patrol on");
    patrol.enable();
  endtask

  task automatic patrol_off();
    reg_write(PATROL_CTRL_OFFSET, patrol_word(1'b0, 1'b0), "patrol off");
    patrol.disable_patrol();
  endtask

  typedef struct {
    bit active;
    bit scanning;
    bit held;
    int bank;
    int sect;
    int retry;
  } patrol_status_t;

  task automatic read_patrol(output patrol_status_t seen, input string tag);
    logic [31:0] value;
    reg_read(PATROL_STATUS_OFFSET, value, tag);
    seen.active   = value[PATROL_STATUS_ACTIVE_LSB];
    seen.scanning = value[PATROL_STATUS_SCANNING_LSB];
    seen.held     = value[PATROL_STATUS_HELD_LSB];
    seen.bank     = field(value, PATROL_STATUS_BANK_MASK, PATROL_STATUS_BANK_LSB);
    seen.sect     = field(value, PATROL_STATUS_SECT_MASK, PATROL_STATUS_SECT_LSB);
    seen.retry    = field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB);
  endtask

  // Rounds, weak sector, margins and skip record against the model
  task automatic check_patrol_registers(input string tag);
    logic [31:0] value;
    reg_read(PATROL_ROUNDS_OFFSET, value, tag);
    cbr_tb.check_eq(field(value, PATROL_ROUNDS_COUNT_MASK, PATROL_ROUNDS_COUNT_LSB),
                    patrol.rounds, {tag, " PATROL_ROUNDS"});
    reg_read(PATROL_WEAK_OFFSET, value, tag);
    cbr_tb.check_eq(value[PATROL_WEAK_VALID_LSB], patrol.weak_valid, {tag, " PATROL_WEAK valid"});
    if (patrol.weak_valid) begin
      cbr_tb.check_eq(field(value, PATROL_WEAK_BANK_MASK, PATROL_WEAK_BANK_LSB), patrol.weak_bank,
                      {tag, " PATROL_WEAK bank"});
      cbr_tb.check_eq(field(value, PATROL_WEAK_SECT_MASK, PATROL_WEAK_SECT_LSB), patrol.weak_sect,
                      {tag, " PATROL_WEAK sector"});
      cbr_tb.check_eq(field(value, PATROL_WEAK_FOUND_MASK, PATROL_WEAK_FOUND_LSB),
                      patrol.weak_found, {tag, " PATROL_WEAK found"});
      for (int word = 0; word < PATROL_MARGIN_COUNT; word++) begin
        reg_read(PATROL_MARGIN_OFFSET + 12'(PATROL_MARGIN_STEP * word), value, tag);
        cbr_tb.check_eq(signed_field(value, PATROL_MARGIN_LOW_MASK, PATROL_MARGIN_LOW_LSB),
                        patrol.weak_margin[2*word], $sformatf("%s PATROL_MARGIN%0d low", tag, word
                        ));
        cbr_tb.check_eq(signed_field(value, PATROL_MARGIN_HIGH_MASK, PATROL_MARGIN_HIGH_LSB),
                        patrol.weak_margin[2*word+1], $sformatf(
                        "%s PATROL_MARGIN%0d high", tag, word));
      end
    end
    reg_read(PATROL_SKIP_OFFSET, value, tag);
    cbr_tb.check_eq(field(value, PATROL_SKIP_COUNT_MASK, PATROL_SKIP_COUNT_LSB), patrol.skip_count,
                    {tag, " PATROL_SKIP count"});
    if (patrol.skip_count != 0) begin
      cbr_tb.check_eq(field(value, PATROL_SKIP_STATUS_MASK, PATROL_SKIP_STATUS_LSB),
                      patrol.skip_status, {tag, " PATROL_SKIP status"});
      cbr_tb.check_eq(field(value, PATROL_SKIP_BANK_MASK, PATROL_SKIP_BANK_LSB), patrol.skip_bank,
                      {tag, " PATROL_SKIP bank"});
      cbr_tb.check_eq(field(value, PATROL_SKIP_SECT_MASK, PATROL_SKIP_SECT_LSB), patrol.skip_sect,
                      {tag, " PATROL_SKIP sector"});
    end
  endtask

  task automatic check_irq_bit(input int lsb, input bit expected, input string tag);
    logic [31:0] value;
    reg_read(IRQ_RAW_OFFSET, value, tag);
    cbr_tb.check_eq(value[lsb], expected, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Macro strobes by physical sector
  // ---------------------------------------------------------------------------
  // Strobes of sectors that only the host reads are checked for the nominal
  // code and a settled macro. Strobes of ignored sectors are dropped. Every
  // other strobe belongs to a scan, and a run of strobes of one sector forms
  // a segment, so the segments give the order of the scans.
  typedef struct {
    int              bank;
    int              psect;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int              strobes;
    int              off_nominal;
  } segment_t;

  segment_t segments          [$];
  bit       host_psect        [NUM_BANKS] [PSECT_LAST+1];
  bit       ignored_psect     [NUM_BANKS] [PSECT_LAST+1];
  int       host_strobes;
  int       host_strobe_faults;
  longint unsigned last_scan_strobe[NUM_BANKS];
  longint unsigned last_info_strobe[NUM_BANKS];

  // Reads of one watched sector, counted only after its bank has read the
  // information block since watch_since. Under a relocation that is once its
  // record write has begun, so the reads of the copy are left out.
  int              watch_bank = 0;
  int              watch_psect = -1;
  longint unsigned watch_since;
  int              watch_reads;

  always @(negedge cbr_tb.clk) begin
    maddr_t   address;
    int       psect;
    bit       nominal;
    segment_t fresh;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[bank] === 1'b1
          && !$isunknown(cbr_tb.fm_addr[bank])) begin
        address = maddr_t'(cbr_tb.fm_addr[bank]);
        psect   = int'(address.psect);
        nominal = cbr_tb.fm_ref_code[bank] === 8'(cbr_tb.ref_model.nominal_ref);
        if (psect >= PSECT_INFO_BASE) begin
          last_info_strobe[bank] = cbr_tb.cycle;
          continue;
        end
        if (bank == watch_bank && psect == watch_psect && last_info_strobe[bank] > watch_since) begin
          watch_reads++;
        end
        if (host_psect[bank][psect]) begin
          host_strobes++;
          if (!nominal || cbr_tb.u_flash.settling[bank]
              || cbr_tb.u_flash.last_code[bank] !== cbr_tb.fm_ref_code[bank]) begin
            host_strobe_faults++;
            cbr_tb.note($sformatf("host strobe bank %0d sector %0d at code %0d, settling %0d", bank,
                                  psect, cbr_tb.fm_ref_code[bank], cbr_tb.u_flash.settling[bank]));
          end
        end else if (!ignored_psect[bank][psect]) begin
          last_scan_strobe[bank] = cbr_tb.cycle;
          if (segments.size() == 0 || segments[$].bank != bank || segments[$].psect != psect) begin
            fresh.bank        = bank;
            fresh.psect       = psect;
            fresh.first_cycle = cbr_tb.cycle;
            fresh.last_cycle  = cbr_tb.cycle;
            fresh.strobes     = 0;
            fresh.off_nominal = 0;
            segments.push_back(fresh);
            if (cbr_tb.verbose) cbr_tb.note($sformatf("scan reads of %0d/%0d begin", bank, psect));
          end
          segments[$].last_cycle = cbr_tb.cycle;
          segments[$].strobes++;
          if (!nominal) segments[$].off_nominal++;
        end
      end
    end
  end

  // Waits until at least count segments have begun.
  task automatic wait_segments(input int count, input int timeout, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    while (segments.size() < count && cbr_tb.cycle - start < timeout) cbr_tb.wait_cycles(16);
    cbr_tb.check(segments.size() >= count, $sformatf(
                 "%s: %0d scans began within %0d cycles", tag, count, timeout));
  endtask

  // Waits until the scan reads of a bank have paused for quiet cycles.
  task automatic wait_scan_quiet(input int quiet, input int timeout, input string tag);
    longint unsigned start;
    longint unsigned latest;
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(64);
      latest = last_scan_strobe[0] > last_scan_strobe[1] ? last_scan_strobe[0]
                                                         : last_scan_strobe[1];
    end while (cbr_tb.cycle - latest < quiet && cbr_tb.cycle - start < timeout);
    cbr_tb.check(cbr_tb.cycle - latest >= quiet, $sformatf("%s: scans quiet", tag));
  endtask

  // A finished segment against an undisturbed patrol scan of the model
  function automatic void check_segment(input int index, input patrol_scan_t expected,
                                        input string tag);
    string name;
    name = $sformatf("%s scan %0d", tag, index);
    if (index >= segments.size()) begin
      cbr_tb.check(1'b0, {name, " seen"});
      return;
    end
    cbr_tb.check_eq(segments[index].bank, expected.bank, {name, " bank"});
    cbr_tb.check_eq(segments[index].psect, expected.psect, {name, " physical sector"});
    if (expected.strobes >= 0) begin
      cbr_tb.check_eq(segments[index].strobes, expected.strobes, {name, " macro reads"});
      cbr_tb.check_eq(segments[index].off_nominal, expected.strobes - patrol.votes * LINES, {
                      name, " reads off the nominal code"});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scan results
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           busy;
    bit           done;
    scan_status_e status;
    bit           from_patrol;
    bit           weak_sector;
    int           psect;
    int           log_count;
  } scan_seen_t;

  task automatic read_scan(output scan_seen_t seen, input string tag);
    logic [31:0] value;
    reg_read(BIST_STATUS_OFFSET, value, tag);
    seen.busy        = value[BIST_STATUS_BUSY_LSB];
    seen.done        = value[BIST_STATUS_DONE_LSB];
    seen.status      = scan_status_e'(field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB));
    seen.from_patrol = value[BIST_STATUS_PATROL_LSB];
    seen.weak_sector = value[BIST_STATUS_WEAK_LSB];
    seen.psect       = field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB);
    seen.log_count   = field(value, BIST_STATUS_LOG_COUNT_MASK, BIST_STATUS_LOG_COUNT_LSB);
  endtask

  // Step log of the last scan against the scan model
  task automatic check_scan_log(input cbr_scan_ref expected, input int count, input string tag);
    logic            [31:0] value;
    scan_log_entry_t        entry;
    cbr_tb.check_eq(count, expected.log_count(), {tag, " log count"});
    for (int index = 0; index < count && index < expected.log_count(); index++) begin
      entry = expected.log_entry(index);
      reg_read(BIST_LOG_P_OFFSET + 12'(BIST_LOG_P_STEP * index), value, tag);
      cbr_tb.check_eq(field(value, BIST_LOG_P_CODE_MASK, BIST_LOG_P_CODE_LSB), entry.code,
                      $sformatf("%s log %0d code", tag, index));
      cbr_tb.check_eq(field(value, BIST_LOG_P_FAIL_MASK, BIST_LOG_P_FAIL_LSB), entry.fail_program,
                      $sformatf("%s log %0d program fails", tag, index));
      reg_read(BIST_LOG_E_OFFSET + 12'(BIST_LOG_E_STEP * index), value, tag);
      cbr_tb.check_eq(field(value, BIST_LOG_E_FAIL_MASK, BIST_LOG_E_FAIL_LSB), entry.fail_erase,
                      $sformatf("%s log %0d erase fails", tag, index));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host reads
  // ---------------------------------------------------------------------------
  // Settle span E and the longest data phase of a miss at a busy bank with
  // single votes, from the wait table of the host read port.
  function automatic int settle_span();
    int settle;
    settle = int'(cbr_tb.u_flash.settle_time / (cbr_tb.CLK_HIGH + cbr_tb.CLK_LOW)) + 1 + 2;
    if (settle < 6) settle = 6;
    if (settle < int'(CFG_RESET.settle_min)) settle = int'(CFG_RESET.settle_min);
    return settle;
  endfunction

  function automatic int larger(input int first, input int second);
    return first > second ? first : second;
  endfunction

  // Largest extra wait W of the wait table at reset timing, with the patrol
  // votes as those of a preempted client.
  function automatic int host_bound();
    int rd_wait;
    int span;
    int wait_most;
    rd_wait   = cbr_tb.ref_model.rd_wait;
    span      = settle_span();
    wait_most = rd_wait + 2 + span;
    wait_most = larger(wait_most, larger(int'(CFG_RESET.prog_pulse), span) + 1);
    wait_most = larger(wait_most, larger(int'(CFG_RESET.suspend_cycles) + 3, span + 1));
    wait_most = larger(wait_most, int'(CFG_RESET.resume_min) + int'(CFG_RESET.suspend_cycles) + 2);
    wait_most = larger(wait_most, 2 * span + patrol.votes * (rd_wait + 1) + rd_wait + 3);
    return wait_most + rd_wait + 3;
  endfunction

  int host_reads;
  int host_wrong;
  int host_slow;
  int host_longest;

  // One host read against the model. A hit must take one cycle and a miss
  // at most the bound of a busy bank.
  task automatic host_read_bounded(input logic [31:0] addr, input string tag);
    cbr_ref_pkg::host_result_t        predicted;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    predicted = cbr_tb.ref_model.host_read(addr);
    cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
    host_reads++;
    if (cycles > host_longest) host_longest = cycles;
    if (resp !== predicted.resp || (predicted.resp === 1'b0 && data !== predicted.data)) begin
      host_wrong++;
      cbr_tb.note($sformatf("%s @%h: resp %b data %h, model resp %b data %h", tag, addr, resp, data,
                            predicted.resp, predicted.data));
    end
    if (predicted.hit ? cycles != 1 : (cycles < predicted.latency || cycles > host_bound())) begin
      host_slow++;
      cbr_tb.note($sformatf("%s @%h: %0d cycles, hit %0d, bound %0d", tag, addr, cycles,
                            predicted.hit, host_bound()));
    end
  endtask

  function automatic void check_host_reads(input string tag);
    cbr_tb.check_eq(host_wrong, 0, {tag, ": host reads with wrong data or response"});
    cbr_tb.check_eq(host_slow, 0, {tag, ": host reads outside their latency"});
    cbr_tb.check_eq(host_strobe_faults, 0, {tag, ": host strobes off the settled nominal code"});
    cbr_tb.measure({tag, "_host_reads"}, real'(host_reads));
    cbr_tb.measure({tag, "_longest_host_read"}, real'(host_longest));
  endfunction

  // ---------------------------------------------------------------------------
  // Repair and spare table
  // ---------------------------------------------------------------------------
  typedef struct {
    bit             busy;
    bit             done;
    repair_status_e status;
    int             spare;
  } repair_seen_t;

  task automatic read_repair(output repair_seen_t seen, input string tag);
    logic [31:0] value;
    reg_read(REPAIR_STATUS_OFFSET, value, tag);
    seen.busy = value[REPAIR_STATUS_BUSY_LSB];
    seen.done = value[REPAIR_STATUS_DONE_LSB];
    seen.status =
        repair_status_e'(field(value, REPAIR_STATUS_STATUS_MASK, REPAIR_STATUS_STATUS_LSB));
    seen.spare = field(value, REPAIR_STATUS_SPARE_MASK, REPAIR_STATUS_SPARE_LSB);
  endtask

  task automatic wait_repair(input int timeout, output repair_seen_t seen, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      read_repair(seen, tag);
      if (!seen.done) cbr_tb.wait_cycles(64);
    end while (!seen.done && cbr_tb.cycle - start < timeout);
    cbr_tb.check(seen.done && !seen.busy, $sformatf("%s ended within %0d cycles", tag, timeout));
  endtask

  // The model learns of a commit by booting the record log from the cells.
  function automatic void model_commit(input int bank);
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
  endfunction

  // Spare table and active CAM of a bank. The sector of a spare that is not
  // mapped carries no meaning.
  task automatic check_table(input int bank, input logic [9:0] expected[SPARES], input string tag);
    logic [31:0] value;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(REC_SPARE_STEP * spare), value, tag);
      cbr_tb.check_eq(field(value, REC_SPARE_STATE_MASK, REC_SPARE_STATE_LSB), expected[spare][9:8],
                      $sformatf("%s REC_SPARE%0d state", tag, spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, REC_SPARE_LSECT_MASK, REC_SPARE_LSECT_LSB),
                        expected[spare][7:0], $sformatf("%s REC_SPARE%0d sector", tag, spare));
      end
      reg_read(CAM_ENTRY_OFFSET + 12'(CAM_ENTRY_STEP * (SPARES * bank + spare)), value, tag);
      cbr_tb.check_eq(value[CAM_ENTRY_VALID_LSB], expected[spare][9:8] == 2'd1, $sformatf(
                      "%s CAM entry %0d valid", tag, SPARES * bank + spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, CAM_ENTRY_LSECT_MASK, CAM_ENTRY_LSECT_LSB),
                        expected[spare][7:0], $sformatf(
                        "%s CAM entry %0d sector", tag, SPARES * bank + spare));
      end
    end
  endtask

  // Host reads of a few lines of a sector against the model
  task automatic check_lines(input int bank, input int sector, input string tag);
    for (int index = 0; index < 16; index++) begin
      host_read_bounded(host_addr(bank, sector, 32 * index + 5, index % 4), tag);
    end
  endtask

  // Moves one programmed cell of a line to the given threshold, which makes
  // the sector weak on the program side.
  function automatic void weaken(input int bank, input int psect, input int line,
                                 input real threshold);
    logic [CODE_W-1:0] cells;
    int                weak_bit;
    cells    = cbr_tb.ref_model.read_cells(bank, psect, line, cbr_tb.ref_model.nominal_ref);
    weak_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && weak_bit < 0; bit_index++) begin
      if (!cells[bit_index]) weak_bit = bit_index;
    end
    cbr_tb.u_flash.force_threshold(bank, psect, line, weak_bit, threshold);
  endfunction

  // ---------------------------------------------------------------------------
  // Start-up
  // ---------------------------------------------------------------------------
  task automatic patrol_bench_start(input string name);
    cbr_tb.begin_test(name);
    patrol = new(cbr_tb.ref_model);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
  endtask

  task automatic patrol_bench_ready();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
  endtask
