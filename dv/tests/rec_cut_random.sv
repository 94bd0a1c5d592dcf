// =============================================================================
// rec_cut_random.sv : random resets in record writes, stores and boots
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int POOL_FIRST    = 16;
  localparam int POOL_SIZE     = 8;
  localparam int USER_SECTOR   = 40;
  localparam int HOST_LINE     = 21;
  localparam int SENSOR_PERIOD = 400;
  localparam int TOP_SLOT      = LOG_SLOTS - 1;

  // The macro model settles a code in 200 ns and raises high voltage
  // 1000 ns after the request, taken here as 96 and 430 cycles with the
  // bank's own registering. The other figures are register reset values.
  localparam int READ_CYCLES   = int'(RD_WAIT_RESET) + 1;
  localparam int SETTLE_CYCLES = 96;
  localparam int HV_CYCLES     = 430;
  localparam int PROGRAM_BOUND = HV_CYCLES + 2 * (SETTLE_CYCLES + READ_CYCLES)
                               + int'(PROG_MAX_PULSES_RESET)
                                 * (int'(PROG_PULSE_RESET) + SETTLE_CYCLES + READ_CYCLES);
  localparam int ERASE_BOUND   = HV_CYCLES + int'(ERASE_MAX_PULSES_RESET)
                                 * (int'(ERASE_PULSE_RESET) + SETTLE_CYCLES + LINES * READ_CYCLES);

  // A boot reads both trim areas and both logs in three passes, waits for
  // a sensor sample, and writes at most two erases and twelve lines (a
  // rewrite, then the finish of a cut compaction with its trim area).
  localparam int BOOT_READS    = 2 * (6 + 2 + 6) + 2 * (3 + 3 + 2) * LOG_SLOTS;
  localparam int BOOT_BOUND    = BOOT_READS * READ_CYCLES + 16 * SETTLE_CYCLES
                               + 2 * SENSOR_PERIOD + 2 * ERASE_BOUND + 12 * PROGRAM_BOUND
                               + int'(DISTURB_SECTORS) + 1000;

  // Record write or store
  localparam int WRITE_BOUND   = ERASE_BOUND + 9 * PROGRAM_BOUND + 1000;

  typedef enum int {
    CUT_NONE,
    CUT_CYCLE,
    CUT_COPY,
    CUT_TRIM,
    CUT_ERASE,
    CUT_TORN
  } cut_kind_e;

  // Cut point of an operation
  typedef struct {
    cut_kind_e kind;
    int        delay;
    int        copy;
    int        pulse;
    bit        torn;
  } cut_t;

  typedef struct {
    bit active;
    bit ready;
    bit busy;
    bit failed;
    bit rewrite;
    int next_slot;
    int seq;
  } log_state_t;

  typedef logic [9:0] spare_table_t[SPARES];

  int                bank;

  // ---------------------------------------------------------------------------
  // Mapping oracle
  // ---------------------------------------------------------------------------
  // The table of the last committed record, and those of the writes cut or
  // failed since then. A boot that ends without the record error settles
  // on one of them.
  logic [9:0]        committed [SPARES];
  spare_table_t      candidates[$];
  log_state_t        state;
  bit                settled_state;

  logic [DATA_W-1:0] host_data[int];
  logic [DATA_W-1:0] user_data;
  int                user_line;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int       writes_committed;
  int       writes_cut;
  int       stores_committed;
  int       stores_cut;
  int       writes_failed;
  int       boots;
  int       boots_cut;
  int       pass_overs;
  int       newer_erases;
  int       compactions;
  int       user_programs;
  int       user_erases;
  int       streak;
  int       longest_streak;
  int       top_slot_cuts;
  int       most_cut_slots;
  int       longest_boot;
  int       last_boot_cycles    = 12_000;
  int       last_append_cycles  = 4_000;
  int       last_compact_cycles = 40_000;
  int       run_left;
  bit [2:0] run_copies;
  bit       record_error_seen;

  // ---------------------------------------------------------------------------
  // Pulses on the information sectors of the bank under test
  // ---------------------------------------------------------------------------
  int     pulse_events;
  int     pulse_psect  = -1;
  int     pulse_line   = -1;
  int     pulse_index;
  int     pulse_ends;
  longint pulse_cycle;
  int     erase_events;
  int     erase_psect;
  longint erase_cycle;
  bit     prog_on;
  bit     erase_on;
  bit     info_pulse_on;

  always @(posedge cbr_tb.clk) begin
    int psect;
    int line;
    psect = int'(cbr_tb.fm_addr[bank][MADDR_W-1-:PSECT_W]);
    line  = int'(cbr_tb.fm_addr[bank][LINE_W-1:0]);
    if (cbr_tb.rst_n !== 1'b1) begin
      pulse_line  = -1;
      pulse_psect = -1;
    end else if (psect == INFO_SECTOR_0 || psect == INFO_SECTOR_1) begin
      if (cbr_tb.fm_prog_en[bank] === 1'b1 && !prog_on) begin
        pulse_index   = (psect == pulse_psect && line == pulse_line) ? pulse_index + 1 : 1;
        pulse_psect   = psect;
        pulse_line    = line;
        pulse_cycle   = longint'(cbr_tb.cycle);
        info_pulse_on = 1'b1;
        pulse_events++;
      end
      if (cbr_tb.fm_erase_en[bank] === 1'b1 && !erase_on) begin
        erase_cycle = longint'(cbr_tb.cycle);
        erase_psect = psect;
        erase_events++;
      end
    end
    if (info_pulse_on && cbr_tb.fm_prog_en[bank] !== 1'b1) begin
      info_pulse_on = 1'b0;
      if (cbr_tb.rst_n === 1'b1) pulse_ends++;
    end
    prog_on  = cbr_tb.fm_prog_en[bank] === 1'b1;
    erase_on = cbr_tb.fm_erase_en[bank] === 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Cut points
  // ---------------------------------------------------------------------------
  longint due_cycle;
  int     seen_pulses;
  int     seen_ends;
  int     seen_erases;
  int     cut_line;

  function automatic void arm(input cut_t plan);
    due_cycle   = plan.kind == CUT_CYCLE ? longint'(cbr_tb.cycle) + plan.delay : -1;
    seen_pulses = pulse_events;
    seen_ends   = pulse_ends;
    seen_erases = erase_events;
    cut_line    = -1;
  endfunction

  function automatic bit cut_due(input cut_t plan);
    bit matched;
    if (plan.kind == CUT_NONE) return 1'b0;
    if (due_cycle < 0 && plan.kind == CUT_ERASE && erase_events != seen_erases) begin
      due_cycle = erase_cycle + plan.delay;
    end
    if (due_cycle < 0 && plan.kind == CUT_TORN && pulse_ends != seen_ends) begin
      seen_ends = pulse_ends;
      if (pulse_line / LOG_SLOTS == 1 && pulse_line < 2 * LOG_SLOTS
          && torn_copy(pulse_psect, pulse_line)) begin
        due_cycle = longint'(cbr_tb.cycle);
        cut_line  = pulse_line;
      end
    end
    if (due_cycle < 0 && pulse_events != seen_pulses) begin
      seen_pulses = pulse_events;
      matched = 1'b0;
      if (plan.kind == CUT_COPY) begin
        matched = pulse_line < RECORD_COPIES * LOG_SLOTS && pulse_line / LOG_SLOTS == plan.copy;
      end
      if (plan.kind == CUT_TRIM) begin
        matched = pulse_line >= AREA_LINE && (pulse_line - AREA_LINE) / 2 == plan.copy;
      end
      if (matched && pulse_index == plan.pulse) begin
        due_cycle = pulse_cycle + plan.delay;
        cut_line  = pulse_line;
      end
    end
    return due_cycle >= 0 && longint'(cbr_tb.cycle) >= due_cycle;
  endfunction

  function automatic string plan_text(input cut_t plan);
    case (plan.kind)
      CUT_CYCLE: return $sformatf("cut at cycle %0d", plan.delay);
      CUT_COPY:  return $sformatf("cut %0d cycles into pulse %0d of copy %0d", plan.delay,
                                  plan.pulse, plan.copy);
      CUT_TRIM:  return $sformatf("cut %0d cycles into pulse %0d of trim copy %0d", plan.delay,
                                  plan.pulse, plan.copy);
      CUT_ERASE: return $sformatf("cut %0d cycles after the erase start", plan.delay);
      CUT_TORN:  return "cut after the pulse of copy 1 that leaves it torn but voted";
      default:   return "no cut";
    endcase
  endfunction

  function automatic cut_t no_cut();
    cut_t plan;
    plan.kind  = CUT_NONE;
    plan.delay = 0;
    plan.copy  = 0;
    plan.pulse = 0;
    plan.torn  = 1'b0;
    return plan;
  endfunction

  function automatic cut_t copy_cut(input int copy);
    cut_t plan;
    plan       = no_cut();
    plan.kind  = CUT_COPY;
    plan.copy  = copy;
    plan.pulse = $urandom_range(3, 1);
    plan.delay = $urandom_range(72, 1);
    return plan;
  endfunction

  // Copy 1 with at most one cell below the nominal code and two or more
  // below the program-verify code is voted with copy 0 but leaves the slot
  // not stable, which a pass-over needs. How many pulses reach that state
  // differs from line to line, so the cells are read after every pulse of
  // copy 1, after the macro model has applied it, to steer the cut.
  function automatic bit torn_copy(input int psect, input int line);
    logic [CODE_W-1:0] whole;
    logic [CODE_W-1:0] nominal_view;
    logic [CODE_W-1:0] verify_view;
    int                below_nominal;
    int                below_verify;
    whole         = cbr_tb.u_flash.read_ideal(bank, psect, line - LOG_SLOTS, RESET_NOMINAL);
    nominal_view  = cbr_tb.u_flash.read_ideal(bank, psect, line, RESET_NOMINAL);
    verify_view   = cbr_tb.u_flash.read_ideal(bank, psect, line, RESET_NOMINAL + RESET_PV);
    below_nominal = 0;
    below_verify  = 0;
    for (int index = 0; index < CODE_W; index++) begin
      if (whole[index]) continue;
      if (nominal_view[index]) below_nominal++;
      if (verify_view[index]) below_verify++;
    end
    return below_nominal <= 1 && below_verify >= 2;
  endfunction

  function automatic cut_t torn_copy_cut();
    cut_t plan;
    plan      = copy_cut(1);
    plan.kind = CUT_TORN;
    plan.torn = 1'b1;
    return plan;
  endfunction

  // Cut of a write or boot
  function automatic cut_t random_cut(input int length, input bit compacting);
    cut_t plan;
    int   draw;
    draw = $urandom_range(99, 0);
    plan = copy_cut($urandom_range(2, 0));
    if (draw < 35) begin
      plan.kind  = CUT_CYCLE;
      plan.delay = $urandom_range(length, 1);
    end else if (compacting && draw < 55) begin
      plan = random_erase_cut();
    end else if (compacting && draw < 65) begin
      plan = trim_cut();
    end else if (compacting && draw < 80) begin
      plan = torn_copy_cut();
    end
    return plan;
  endfunction

  // A run without copy 2 cuts leaves no written third copy, as a
  // pass-over needs. Once a log is full, some boots are left to end, so
  // that a pass-over or compaction is checked. The full log is the
  // reference model's view at the reset, which steers the stimulus only.
  function automatic cut_t run_cut();
    int draw;
    draw = $urandom_range(99, 0);
    if (cbr_tb.ref_model.highest_nonblank[bank] == TOP_SLOT) begin
      if (draw < 15) return random_erase_cut();
      if (draw < 25) return trim_cut();
      if (draw < 45) return torn_copy_cut();
      if (draw < 70) return no_cut();
    end
    return copy_cut(run_copy());
  endfunction

  function automatic int run_copy();
    int copy;
    do copy = $urandom_range(2, 0); while (!run_copies[copy]);
    return copy;
  endfunction

  function automatic void start_run(input int length, input int all_copies, input string tag);
    int draw;
    draw       = $urandom_range(99, 0);
    run_left   = length;
    run_copies = draw < all_copies ? 3'b111 : (draw % 2 == 1 ? 3'b010 : 3'b011);
    cbr_tb.note($sformatf("%s: run of %0d cut boots in copies %b", tag, run_left, run_copies));
  endfunction

  function automatic cut_t random_erase_cut();
    cut_t plan;
    plan       = no_cut();
    plan.kind  = CUT_ERASE;
    plan.delay = $urandom_range(14_000, 1);
    return plan;
  endfunction

  function automatic cut_t trim_cut();
    cut_t plan;
    plan      = copy_cut($urandom_range(2, 0));
    plan.kind = CUT_TRIM;
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] rec_register(input logic [11:0] offset);
    return offset + 12'(bank) * cbr_regs_pkg::REC_STRIDE;
  endfunction

  function automatic logic [11:0] pe_register(input logic [11:0] offset);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_refused, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, expect_refused, {tag, expect_refused ? " refused" : " accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  task automatic read_state(output log_state_t value, input string tag);
    logic [31:0] word;
    reg_read(rec_register(cbr_regs_pkg::REC_STATE_OFFSET), word, {tag, " REC_STATE"});
    value.active    = word[cbr_regs_pkg::REC_STATE_ACTIVE_LSB];
    value.ready     = word[cbr_regs_pkg::REC_STATE_READY_LSB];
    value.busy      = word[cbr_regs_pkg::REC_STATE_BUSY_LSB];
    value.failed    = word[cbr_regs_pkg::REC_STATE_REC_ERROR_LSB];
    value.rewrite   = word[cbr_regs_pkg::REC_STATE_BOOT_REWRITE_LSB];
    value.next_slot = int'((word & cbr_regs_pkg::REC_STATE_NEXT_SLOT_MASK)
                           >> cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB);
    value.seq       = int'(word & cbr_regs_pkg::REC_STATE_SEQ_MASK);
  endtask

  function automatic string state_text(input log_state_t value);
    return $sformatf("active %0d next %0d seq %0d rewrite %0d rec_error %0d", 264 + value.active,
                     value.next_slot, value.seq, value.rewrite, value.failed);
  endfunction

  task automatic read_table(output logic [9:0] entries[SPARES], input string tag);
    logic [31:0] word;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_register(cbr_regs_pkg::REC_SPARE_OFFSET) + 12'(4 * spare), word,
               {tag, " REC_SPARE"});
      entries[spare] = word[9:0];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  function automatic bit in_use(input logic [1:0] spare_state);
    return spare_state == 2'd1 || spare_state == 2'd3;
  endfunction

  function automatic bit same_table(input logic [9:0] first[SPARES],
                                    input logic [9:0] second[SPARES]);
    foreach (first[spare]) if (first[spare] !== second[spare]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int physical_of(input logic [9:0] entries[SPARES], input int lsect);
    foreach (entries[spare]) begin
      if (in_use(entries[spare][9:8]) && int'(entries[spare][7:0]) == lsect) begin
        return spare_psect(spare);
      end
    end
    return lsect;
  endfunction

  // Random valid spare table
  function automatic void random_table(output logic [9:0] entries[SPARES]);
    int order[$];
    int taken;
    do begin
      order.delete();
      for (int index = 0; index < POOL_SIZE; index++) order.push_back(POOL_FIRST + index);
      order.shuffle();
      taken = 0;
      foreach (entries[spare]) begin
        entries[spare][9:8] = 2'($urandom_range(3, 0));
        entries[spare][7:0] = 8'($urandom_range(255, 0));
        if (in_use(entries[spare][9:8])) entries[spare][7:0] = 8'(order[taken++]);
      end
    end while (same_table(entries, committed));
  endfunction

  // Sequence order modulo 4096
  function automatic bit newer(input int first, input int second);
    int ahead;
    ahead = (first - second) & 12'hFFF;
    return ahead >= 1 && ahead <= 2047;
  endfunction

  function automatic bit allowed(input logic [9:0] entries[SPARES]);
    if (same_table(entries, committed)) return 1'b1;
    foreach (candidates[index]) if (same_table(entries, candidates[index])) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string allowed_text();
    string text;
    text = {"committed", cbr_tb.rf_table_text(committed)};
    foreach (candidates[index]) begin
      text = {text, $sformatf(", cut %0d", index), cbr_tb.rf_table_text(candidates[index])};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Log cells
  // ---------------------------------------------------------------------------
  // Written, accepted and cut slots
  function automatic void scan_log(input int psect, output int highest, output int top,
                                   output logic [127:0] record, output int cut_slots);
    cbr_ref_pkg::slot_result_t result;
    highest   = -1;
    top       = -1;
    record    = '1;
    cut_slots = 0;
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      result = cbr_tb.ref_model.read_slot(bank, slot, psect);
      if (result.blank) continue;
      highest = slot;
      if (!result.clean) cut_slots++;
      if (result.accepted) begin
        top    = slot;
        record = result.voted;
      end
    end
  endfunction

  // REC_STATE against the cells
  function automatic void check_cells(input log_state_t value, input logic [9:0] shown[SPARES],
                                      input string tag);
    logic [127:0] record;
    logic [127:0] other_record;
    logic [  9:0] stored[SPARES];
    int           highest;
    int           top;
    int           other_highest;
    int           other_top;
    int           cut_slots;
    int           other_cut_slots;
    int           psect;
    psect = INFO_SECTOR_0 + int'(value.active);
    scan_log(psect, highest, top, record, cut_slots);
    scan_log(INFO_SECTOR_0 + INFO_SECTOR_1 - psect, other_highest, other_top, other_record,
             other_cut_slots);
    if (cut_slots > most_cut_slots) most_cut_slots = cut_slots;
    if (other_cut_slots > most_cut_slots) most_cut_slots = other_cut_slots;

    cbr_tb.check_eq(value.next_slot, highest + 1, $sformatf(
                    "%s: NEXT_SLOT one above the highest written slot of %0d", tag, psect));
    if (top < 0) begin
      cbr_tb.check(other_top < 0 && !value.active, $sformatf(
                   "%s: no accepted record in %0d, so none in either sector and 264 active",
                   tag, psect));
      foreach (stored[spare]) stored[spare] = '0;
      cbr_tb.check(same_table(shown, stored), {tag, ": empty table without a record"});
      return;
    end
    foreach (stored[spare]) stored[spare] = record[32+10*spare+:10];
    cbr_tb.check_eq(int'(record[123:112]), value.seq, $sformatf(
                    "%s: SEQ of the highest accepted record, slot %0d of %0d", tag, top, psect));
    cbr_tb.check(same_table(shown, stored), $sformatf(
                 "%s: REC_SPARE%s is the table of slot %0d of %0d%s", tag,
                 cbr_tb.rf_table_text(shown), top, psect, cbr_tb.rf_table_text(stored)));
    if (other_top >= 0) begin
      cbr_tb.check(!newer(int'(other_record[123:112]), value.seq),
                   $sformatf("%s: slot %0d of the other sector holds %0d, newer than SEQ %0d",
                             tag, other_top, other_record[123:112], value.seq));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] host_addr(input int sector, input int line, input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // CAM entries and pool reads
  task automatic check_mapping(input logic [9:0] shown[SPARES], input string tag);
    logic [31:0] value;
    logic        resp;
    int          cycles;
    int          word;
    foreach (shown[spare]) begin
      reg_read(cbr_regs_pkg::CAM_ENTRY_OFFSET + 12'(4 * (SPARES * bank + spare)), value,
               {tag, " CAM_ENTRY"});
      cbr_tb.check_eq(value[cbr_regs_pkg::CAM_ENTRY_VALID_LSB], in_use(shown[spare][9:8]),
                      $sformatf("%s: CAM entry of spare %0d valid", tag, spare));
      if (in_use(shown[spare][9:8])) begin
        cbr_tb.check_eq(value[7:0], shown[spare][7:0], $sformatf(
                        "%s: CAM entry of spare %0d sector", tag, spare));
      end
    end
    for (int lsect = POOL_FIRST; lsect < POOL_FIRST + POOL_SIZE; lsect++) begin
      word = $urandom_range(3, 0);
      cbr_tb.u_ahb.read(host_addr(lsect, HOST_LINE, word), 3'd2, value, resp, cycles);
      cbr_tb.check(resp === 1'b0 && value === host_data[physical_of(shown, lsect)][32*word+:32],
                   $sformatf("%s: host read of sector %0d from sector %0d, %h seen", tag, lsect,
                             physical_of(shown, lsect), value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // User commands on a sector that no table maps
  // ---------------------------------------------------------------------------
  task automatic pe_wait(output logic [31:0] status, input int bound, input string tag);
    longint start;
    start = longint'(cbr_tb.cycle);
    do begin
      reg_read(pe_register(cbr_regs_pkg::PE_STATUS_OFFSET), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1
               && longint'(cbr_tb.cycle) - start < bound);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, $sformatf(
                 "%s ended within %0d cycles", tag, bound));
    cbr_tb.check_eq((status & cbr_regs_pkg::PE_STATUS_STATUS_MASK)
                    >> cbr_regs_pkg::PE_STATUS_STATUS_LSB, cbr_regs_pkg::PE_STATUS_STATUS_OK,
                    {tag, " status OK"});
  endtask

  // User erase or program
  task automatic user_command(input bit erase, input bit refused, input string tag);
    logic [31:0] status;
    logic [31:0] value;
    logic        resp;
    int          cycles;
    if (!erase && user_line >= LINES) return;
    reg_write(pe_register(cbr_regs_pkg::PE_ADDR_OFFSET),
              (32'(USER_SECTOR) << cbr_regs_pkg::PE_ADDR_SECT_LSB) | 32'(erase ? 0 : user_line),
              1'b0, {tag, " PE_ADDR"});
    if (!erase) begin
      for (int word = 0; word < 4; word++) begin
        user_data[32*word+:32] = $urandom();
        reg_write(pe_register(cbr_regs_pkg::PE_DATA_OFFSET) + 12'(4 * word),
                  user_data[32*word+:32], 1'b0, {tag, " PE_DATA"});
      end
    end
    reg_write(pe_register(cbr_regs_pkg::PE_CTRL_OFFSET), cbr_regs_pkg::PE_CTRL_START_MASK
              | (erase ? cbr_regs_pkg::PE_CTRL_OP_MASK : 32'd0), refused,
              {tag, erase ? " erase start" : " program start"});
    if (refused) return;
    pe_wait(status, erase ? ERASE_BOUND + 1000 : PROGRAM_BOUND + 1000,
            {tag, erase ? " user erase" : " user program"});
    if (erase) begin
      user_erases++;
      user_line = 0;
      return;
    end
    user_programs++;
    for (int word = 0; word < 4; word++) begin
      cbr_tb.u_ahb.read(host_addr(USER_SECTOR, user_line, word), 3'd2, value, resp, cycles);
      cbr_tb.check(resp === 1'b0 && value === user_data[32*word+:32], $sformatf(
                   "%s: programmed line %0d word %0d reads %h, expected %h", tag, user_line,
                   word, value, user_data[32*word+:32]));
    end
    user_line++;
  endtask

  task automatic user_step(input bit erase_first, input string tag);
    if (erase_first || user_line >= LINES) user_command(1'b1, 1'b0, tag);
    user_command(1'b0, 1'b0, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Checks after a boot and after a commit
  // ---------------------------------------------------------------------------
  // Newer sector at the reset
  int reset_newer = -1;
  int reset_newer_seq;

  function automatic void find_newer();
    logic [127:0] record[2];
    int           top   [2];
    int           highest;
    int           cut_slots;
    int           seq   [2];
    for (int index = 0; index < 2; index++) begin
      scan_log(INFO_SECTOR_0 + index, highest, top[index], record[index], cut_slots);
      seq[index] = int'(record[index][123:112]);
    end
    reset_newer = -1;
    for (int index = 0; index < 2; index++) begin
      if (top[index] >= 0 && (top[1-index] < 0 || newer(seq[index], seq[1-index]))) begin
        reset_newer     = INFO_SECTOR_0 + index;
        reset_newer_seq = seq[index];
      end
    end
  endfunction

  // A boot that ends with a record older than the newest one accepted at
  // its reset has passed that sector over, whether the older record stays
  // in the other sector or a finished compaction brings it back. A boot
  // that erases the newer sector, cut or not, has begun a pass-over.
  function automatic void count_change(input log_state_t value);
    if (reset_newer >= 0 && newer(reset_newer_seq, value.seq)) begin
      pass_overs++;
      cbr_tb.note($sformatf("sector %0d passed over", reset_newer));
    end else if (settled_state && value.active != state.active && newer(value.seq, state.seq)) begin
      compactions++;
    end
  endfunction

  task automatic check_boot(input int cycles, input string tag);
    log_state_t  value;
    logic [ 9:0] shown[SPARES];
    read_state(value, tag);
    read_table(shown, tag);
    cbr_tb.note($sformatf("%s: ready after %0d cycles, %s,%s", tag, cycles, state_text(value),
                          cbr_tb.rf_table_text(shown)));
    cbr_tb.check(value.ready && !value.busy, {tag, ": REC_STATE ready and not busy"});
    cbr_tb.check(!value.failed, $sformatf(
                 "%s: a boot without a reset of its own ends without the record error", tag));
    cbr_tb.check(allowed(shown), $sformatf(
                 "%s: REC_SPARE%s is the last committed table or one cut after it (%s)", tag,
                 cbr_tb.rf_table_text(shown), allowed_text()));
    check_mapping(shown, tag);
    check_cells(value, shown, tag);
    count_change(value);
    state         = value;
    settled_state = 1'b1;

    // The record error leaves the choice open, so the oracle keeps every
    // table it allowed before
    record_error_seen = value.failed;
    if (value.failed) begin
      user_command(1'b1, 1'b1, tag);
      return;
    end
    committed = shown;
    candidates.delete();
    user_step(1'b1, tag);
  endtask

  task automatic check_commit(input bit store, input bit compacting, input string tag);
    log_state_t  value;
    logic [ 9:0] shown[SPARES];
    read_state(value, tag);
    read_table(shown, tag);
    cbr_tb.check(value.ready && value.failed == record_error_seen, {
                 tag, ": REC_STATE ready, the record error flag kept until reset"});
    cbr_tb.check_eq(value.active, compacting ? !state.active : state.active, {
                    tag, ": ACTIVE after the commit"});
    cbr_tb.check_eq(value.next_slot, compacting ? 1 : state.next_slot + 1, {
                    tag, ": NEXT_SLOT after the commit"});
    cbr_tb.check_eq(value.seq, (state.seq + 1) & 12'hFFF, {tag, ": SEQ after the commit"});
    cbr_tb.check(same_table(shown, committed), $sformatf(
                 "%s: REC_SPARE%s is the committed table%s", tag, cbr_tb.rf_table_text(shown),
                 cbr_tb.rf_table_text(committed)));
    check_mapping(shown, tag);
    check_cells(value, shown, tag);
    if (compacting) compactions++;
    state = value;
  endtask

  // ---------------------------------------------------------------------------
  // Resets and boots
  // ---------------------------------------------------------------------------
  // Power loss or design reset
  task automatic cut_now();
    if ($urandom_range(1, 0)) cbr_tb.power_cycle();
    else cbr_tb.reset_dut();
  endtask

  function automatic cut_t boot_cut();
    if (run_left > 0) return run_cut();
    if ($urandom_range(99, 0) >= 30) return no_cut();
    return random_cut(last_boot_cycles, 1'b0);
  endfunction

  // Boots until one is not cut
  task automatic boot(input bit after_cut, input string tag);
    cut_t   plan;
    longint start;
    bit     cut;
    bit     passed;
    int     attempt;
    int     erases;
    attempt = 0;
    if (!after_cut) cut_now();
    do begin
      find_newer();
      plan   = boot_cut();
      start  = longint'(cbr_tb.cycle);
      erases = erase_events;
      passed = 1'b0;
      arm(plan);
      boots++;
      cut = 1'b0;
      while (cbr_tb.bank_ready[bank] !== 1'b1 && longint'(cbr_tb.cycle) - start < BOOT_BOUND) begin
        if (erase_events != erases && erase_psect == reset_newer) passed = 1'b1;
        if (cut_due(plan)) begin
          cut = 1'b1;
          break;
        end
        cbr_tb.wait_cycles(1);
      end
      if (passed) begin
        newer_erases++;
        cbr_tb.note($sformatf("%s: boot %0d erased sector %0d, newer at the reset with %0d%s", tag,
                              attempt, reset_newer, reset_newer_seq, cut ? ", cut" : ""));
      end
      if (cut) begin
        boots_cut++;
        streak++;
        if (streak > longest_streak) longest_streak = streak;
        if (run_left > 0) run_left--;
        if (cut_line >= 0 && cut_line < RECORD_COPIES * LOG_SLOTS
            && cut_line % LOG_SLOTS == TOP_SLOT) begin
          top_slot_cuts++;
        end
        if (cbr_tb.verbose || attempt < 2) begin
          cbr_tb.note($sformatf("%s: boot %0d %s (line %0d)", tag, attempt, plan_text(plan),
                                cut_line));
        end
        attempt++;
        cut_now();
      end
    end while (cut);
    if (attempt > 2) cbr_tb.note($sformatf("%s: %0d boots cut in a row", tag, attempt));

    cbr_tb.check(cbr_tb.bank_ready[bank] === 1'b1, $sformatf(
                 "%s: bank %0d ready within %0d cycles of the reset", tag, bank, BOOT_BOUND));
    if (cbr_tb.bank_ready[bank] !== 1'b1) begin
      cbr_tb.finish();
    end
    last_boot_cycles = int'(longint'(cbr_tb.cycle) - start);
    if (last_boot_cycles > longest_boot) longest_boot = last_boot_cycles;
    streak = 0;
    check_boot(last_boot_cycles, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Record writes and stores
  // ---------------------------------------------------------------------------
  task automatic ensure_trim_table(input bit renew, input string tag);
    logic [31:0] value;
    reg_read(TRIM_STATUS_OFFSET, value, {tag, " TRIM_STATUS"});
    if (!renew && value[8+bank]) return;

    cbr_tb.trim_write_table(bank, random_trim_table());
  endtask

  // Zero offsets keep every code at its untrimmed value whichever table a
  // boot loads, so the cells read the same to the test and the design
  function automatic table_t random_trim_table();
    return uniform_table($urandom_range(60, 4), $urandom_range(25, 4), 0, 0, 0);
  endfunction

  task automatic write_step(input bit store, input cut_t plan, input string tag, output bit cut);
    logic [ 9:0] entries[SPARES];
    logic [31:0] status;
    longint      start;
    bit          compacting;
    int          polls;

    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, 1'b0, {tag, " test mode"});
    compacting = store || state.next_slot >= LOG_SLOTS;
    if (store) begin
      ensure_trim_table($urandom_range(2, 0) == 0, tag);
      entries = committed;
    end else begin
      random_table(entries);
      foreach (entries[spare]) begin
        reg_write(rec_register(cbr_regs_pkg::REC_TABLE_OFFSET) + 12'(4 * spare),
                  32'(entries[spare]), 1'b0, {tag, " REC_TABLE"});
      end
    end
    cbr_tb.note($sformatf("%s: %s%s%s, %s", tag, store ? "store" : "record write",
                          compacting ? " compacting" : "", store ? "" :
                          cbr_tb.rf_table_text(entries), plan_text(plan)));

    start = longint'(cbr_tb.cycle);
    reg_write(rec_register(cbr_regs_pkg::REC_CTRL_OFFSET),
              store ? cbr_regs_pkg::REC_CTRL_STORE_MASK : cbr_regs_pkg::REC_CTRL_START_MASK,
              1'b0, {tag, " REC_CTRL"});
    arm(plan);
    cut   = 1'b0;
    polls = 0;
    status = '0;
    while (longint'(cbr_tb.cycle) - start < WRITE_BOUND) begin
      if (cut_due(plan)) begin
        cut = 1'b1;
        break;
      end
      if (++polls % 16 == 0) begin
        reg_read(rec_register(cbr_regs_pkg::REC_STATUS_OFFSET), status, {tag, " REC_STATUS"});
        if (status[cbr_regs_pkg::REC_STATUS_DONE_LSB] === 1'b1) break;
      end
      cbr_tb.wait_cycles(1);
    end

    // Runs after cut compactions
    if (cut) begin
      if (store) stores_cut++;
      else writes_cut++;
      if (!store) candidates.push_back(entries);
      if (compacting && run_left == 0 && (plan.torn || $urandom_range(1, 0))) begin
        start_run(LOG_SLOTS + $urandom_range(16, 0), plan.torn ? 0 : 20, tag);
      end
      cut_now();
      boot(1'b1, {tag, " boot"});
      return;
    end

    cbr_tb.check(status[cbr_regs_pkg::REC_STATUS_DONE_LSB] === 1'b1, $sformatf(
                 "%s: ended within %0d cycles", tag, WRITE_BOUND));
    if (compacting) last_compact_cycles = int'(longint'(cbr_tb.cycle) - start);
    else last_append_cycles = int'(longint'(cbr_tb.cycle) - start);

    // After a boot with the record error a compacting write may be refused
    // again, and its slot may be resolved either way later
    if (record_error_seen && status[cbr_regs_pkg::REC_STATUS_ERROR_LSB] === 1'b1) begin
      writes_failed++;
      if (!store) candidates.push_back(entries);
      cbr_tb.note($sformatf("%s: not committed, REC_ERROR still set", tag));
      return;
    end
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, ": REC_STATUS committed"});
    if (status[cbr_regs_pkg::REC_STATUS_COMMITTED_LSB] !== 1'b1) begin
      writes_failed++;
      if (!store) candidates.push_back(entries);
      return;
    end
    if (store) stores_committed++;
    else writes_committed++;
    committed = entries;
    candidates.delete();
    check_commit(store, compacting, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Part
  // ---------------------------------------------------------------------------
  // Pool, spares and first log
  task automatic build_part();
    logic [       9:0] entries[SPARES];
    logic [DATA_W-1:0] data;
    int                layout;
    int                count;
    int                psect;
    int                first_seq;
    foreach (committed[spare]) committed[spare] = '0;
    for (int index = 0; index < POOL_SIZE + SPARES; index++) begin
      psect = index < POOL_SIZE ? POOL_FIRST + index : spare_psect(index - POOL_SIZE);
      for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
      host_data[psect] = data;
      cbr_tb.u_flash.preload_line(bank, psect, HOST_LINE, cbr_tb.ref_model.encode(data));
    end

    layout = $urandom_range(3, 0);
    if (layout == 0) begin
      cbr_tb.note("part: blank information sectors");
      return;
    end
    count     = layout == 2 ? LOG_SLOTS : $urandom_range(LOG_SLOTS - 1, 1);
    psect     = layout == 3 ? INFO_SECTOR_1 : INFO_SECTOR_0;
    first_seq = $urandom_range(4095, 1);
    random_table(entries);
    cbr_tb.preload_log(bank, psect, 0, count, first_seq, entries);
    committed = entries;
    if ($urandom_range(1, 0)) begin
      random_table(entries);
      cbr_tb.preload_log(bank, INFO_SECTOR_0 + INFO_SECTOR_1 - psect, 0,
                         $urandom_range(LOG_SLOTS, 1), (first_seq - 300) & 12'hFFF, entries);
    end
    if ($urandom_range(1, 0)) begin
      cbr_tb.preload_trim_area(bank, psect, (first_seq + count - 1) & 12'hFFF, random_trim_table());
    end
    cbr_tb.note($sformatf("part: %0d records from %0d in sector %0d,%s", count, first_seq, psect,
                          cbr_tb.rf_table_text(committed)));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int    steps;
    int    draw;
    bit    cut;
    string tag;

    cbr_tb.begin_test("rec_cut_random");
    bank = int'(cbr_tb.seed % 2);

    // Erased cells without the weak tail, which could reach the blank-check
    // code and make a copy that was never written read written. The record
    // error that the rule still allows needs such a cell or lost margin.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    build_part();
    cbr_tb.sensor_set(100);
    cbr_tb.sensor_start(SENSOR_PERIOD);

    cbr_tb.note($sformatf("bank %0d, boot bound %0d cycles, write bound %0d cycles", bank,
                          BOOT_BOUND, WRITE_BOUND));
    boot(1'b0, "power-on");

    // First run fills two logs
    start_run(2 * LOG_SLOTS - state.next_slot + 8, 40, "power-on");
    steps = cbr_tb.tb_length(200, 800);
    for (int step = 0; step < steps; step++) begin
      tag  = $sformatf("step %0d", step);
      draw = $urandom_range(99, 0);
      if (run_left == 0 && draw < 4) begin
        start_run($urandom_range(cbr_tb.tb_length(LOG_SLOTS + 8, 2 * LOG_SLOTS + 16), 8), 40,
                  tag);
      end
      // Every run write shortens the run, so that a log that refuses
      // every write cannot hold the campaign
      if (run_left > 0) begin
        write_step(1'b0, copy_cut(run_copy()), tag, cut);
        run_left = run_left > (cut ? 2 : 8) ? run_left - (cut ? 2 : 8) : 0;
      end else if (draw < 40) begin
        write_step(1'b0, $urandom_range(99, 0) < 45 ?
                   random_cut(state.next_slot >= LOG_SLOTS ? last_compact_cycles :
                              last_append_cycles, state.next_slot >= LOG_SLOTS) : no_cut(), tag,
                   cut);
      end else if (draw < 52) begin
        write_step(1'b1, $urandom_range(99, 0) < 50 ? random_cut(last_compact_cycles, 1'b1) :
                   no_cut(), tag, cut);
      end else if (draw < 64) begin
        if (!record_error_seen) user_step($urandom_range(1, 0), tag);
      end else begin
        boot(1'b0, tag);
      end
    end

    cbr_tb.note($sformatf({"SUMMARY bank %0d: writes committed %0d, writes cut %0d, ",
                           "stores committed %0d, stores cut %0d, not committed %0d, boots %0d, ",
                           "boots cut %0d, pass-overs %0d, boots erasing the newer sector %0d, ",
                           "compactions %0d, longest cut run %0d, cut rewrites in slot 63 %0d, ",
                           "most cut slots in a sector %0d, user programs %0d, user erases %0d, ",
                           "longest boot %0d cycles"},
                          bank, writes_committed, writes_cut, stores_committed, stores_cut,
                          writes_failed, boots, boots_cut, pass_overs, newer_erases, compactions,
                          longest_streak, top_slot_cuts, most_cut_slots, user_programs,
                          user_erases, longest_boot));
    cbr_tb.measure("rec_cut_random_boots_cut", boots_cut);
    cbr_tb.measure("rec_cut_random_longest_cut_run", longest_streak);
    cbr_tb.measure("rec_cut_random_longest_boot", longest_boot);
    cbr_tb.check(boots_cut > 0 && writes_cut > 0 && writes_committed > 0,
                 "the campaign cut boots and writes and committed writes");
    cbr_tb.finish();
  end

endmodule
