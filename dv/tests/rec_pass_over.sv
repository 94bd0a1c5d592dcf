// =============================================================================
// rec_pass_over.sv : passed-over sectors and the compaction erase conditions
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int STEADY = 100;
  localparam int TIMEOUT = 600_000;
  localparam int TOP = LOG_SLOTS - 1;
  localparam int OLD_SECTOR = 8;
  localparam int NEW_SECTOR = 9;
  localparam int TABLE_SECTOR = 12;
  localparam int USER_SECTOR = 20;
  localparam int USER_LINE = 5;
  localparam int HOST_LINE = 17;
  localparam int LOCKED_BOOTS = 3;
  localparam int DRIFT_SLOT = 14;
  localparam int DRIFT_CELL = 43;
  localparam int FAINT_CELLS = 2;

  // Threshold of a drifted erased cell, between the blank-check code (120)
  // and nominal (128), so that its copy reads written at the blank check
  // and blank at nominal
  localparam real DRIFT_LEVEL = 125.0;

  // Threshold of a cell that a cut pulse left between nominal and the
  // program-verify code, with or without the trim tables of the cases
  // (nominal 128 to 130, verify code 144 or 145). It reads programmed at
  // nominal and erased at the verify code.
  localparam real FAINT_LEVEL = 136.0;

  // Threshold of the cells of a copy 2 whose pulse was cut early, below the
  // blank-check code, so that the copy reads blank
  localparam real EARLY_LEVEL = 110.0;

  // Threshold just above the program-verify code of the stored table (145)
  // and below its nominal code plus PV_OFFSET (146)
  localparam real EDGE_LEVEL = 145.5;

  // Newest record of the full sector 264 in the cases that have one
  localparam int NEWEST = 100;

  typedef enum int {
    TRIM_CUT,
    BLANK_PART,
    STABLE_LOWER,
    RESIDUAL,
    DRIFTED_COPY2,
    TWO_CELLS_COPY2,
    FAINT_COPY2_TOP,
    TORN_COPY2_TOP,
    TRIM_VERIFY_EDGE
  } case_e;

  // What the rule gives for a case. The compaction goes into target with
  // the number final_seq, and table_value is the trim table in use, loaded
  // from the trim area of trim_sector. A boot that only passes over clears
  // that sector. The record write after the boot commits record_seq into
  // slot record_slot of record_sector.
  typedef struct {
    int         passed_over;
    int         active;
    int         chosen;
    int         chosen_seq;
    bit         compacts;
    bit         refused;
    int         target;
    int         final_seq;
    bit         trim;
    int         trim_sector;
    table_t     table_value;
    logic [9:0] entries[SPARES];
    int         record_sector;
    int         record_slot;
    int         record_seq;
  } outcome_t;

  // The sector log that the case builds, as the boot reads it
  typedef struct {
    int psect;
    int last_cut;
    int cut_copy2_written;
    bit any_stable;
    bit copy2_written;
  } built_t;

  logic [9:0] old_entries[SPARES];
  logic [9:0] new_entries[SPARES];
  logic [9:0] empty_entries[SPARES];
  table_t     old_table;
  table_t     stored_table;

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  // Every second cell that must be 0 is left erased, as by a program cut
  // halfway through its pulses. The vote rejects such a slot.
  function automatic logic [CODE_W-1:0] half_torn(input logic [CODE_W-1:0] codeword);
    bit leave;
    leave = 1'b0;
    for (int index = 0; index < CODE_W; index++) begin
      if (codeword[index]) continue;
      if (leave) codeword[index] = 1'b1;
      leave = !leave;
    end
    return codeword;
  endfunction

  // The first count cells from bit first on that must be 0 are left erased
  function automatic logic [CODE_W-1:0] torn_cells(input logic [CODE_W-1:0] codeword,
                                                   input int first, input int count);
    int left;
    left = 0;
    for (int index = first; index < CODE_W && left < count; index++) begin
      if (!codeword[index]) begin
        codeword[index] = 1'b1;
        left++;
      end
    end
    return codeword;
  endfunction

  // Two cells of a copy flipped, as by retention and disturb, which no
  // copy can correct
  function automatic logic [CODE_W-1:0] broken(input logic [CODE_W-1:0] codeword);
    codeword[17] = ~codeword[17];
    codeword[18] = ~codeword[18];
    return codeword;
  endfunction

  function automatic void put_copy(input int bank, input int psect, input int slot,
                                   input int copy, input logic [CODE_W-1:0] codeword);
    cbr_tb.u_flash.preload_line(bank, psect, LOG_SLOTS * copy + slot, codeword);
  endfunction

  // Slots first to 63 hold a boot rewrite each, cut in copy 1
  function automatic void cut_rewrites(input int bank, input int psect, input int first,
                                       input int seq_number, input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.ref_model.record_codeword(seq_number, entries);
    for (int slot = first; slot < LOG_SLOTS; slot++) begin
      put_copy(bank, psect, slot, 0, codeword);
      put_copy(bank, psect, slot, 1, half_torn(codeword));
    end
  endfunction

  // A copy whose first count programmed cells from bit first on stopped at
  // the given level
  function automatic void weak_copy(input int bank, input int psect, input int slot,
                                    input int copy, input logic [CODE_W-1:0] codeword,
                                    input int first, input int count, input real level);
    int left;
    put_copy(bank, psect, slot, copy, codeword);
    left = count;
    for (int index = first; index < CODE_W && left > 0; index++) begin
      if (codeword[index]) continue;
      cbr_tb.u_flash.force_threshold(bank, psect, LOG_SLOTS * copy + slot, index, level);
      left--;
    end
  endfunction

  // Slot of a write cut in copy 1, whose copy 1 reads right at nominal and
  // has two cells short of the program-verify code
  function automatic void cut_in_copy1(input int bank, input int psect, input int slot,
                                       input int seq_number, input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.ref_model.record_codeword(seq_number, entries);
    put_copy(bank, psect, slot, 0, codeword);
    weak_copy(bank, psect, slot, 1, codeword, 0, FAINT_CELLS, FAINT_LEVEL);
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic string case_text(input case_e kind);
    case (kind)
      TRIM_CUT:        return "store cut after its trim area";
      BLANK_PART:      return "blank part, both sectors filled by cut rewrites";
      STABLE_LOWER:    return "stable slot 0 under an unstable chosen record";
      RESIDUAL:        return "copy 2 written over copies short of verify";
      DRIFTED_COPY2:   return "drifted cell in a blank copy 2";
      TWO_CELLS_COPY2: return "two drifted cells in a blank copy 2";
      FAINT_COPY2_TOP: return "faint copy 2 in slot 63, no whole slot";
      TORN_COPY2_TOP:  return "torn copy 2 in slot 63, no whole slot";
      default:         return "copy 1 just above the trimmed verify code";
    endcase
  endfunction

  function automatic void build_case(input case_e kind, input int bank, output outcome_t expected,
                                     output built_t built);
    logic [CODE_W-1:0] codeword;
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
    expected.passed_over   = -1;
    expected.refused       = 1'b0;
    expected.compacts      = 1'b1;
    expected.trim          = 1'b0;
    expected.table_value   = old_table;
    expected.record_slot   = 1;
    built.psect             = INFO_SECTOR_1;
    built.last_cut          = TOP;
    built.cut_copy2_written = 0;
    built.any_stable        = 1'b0;
    built.copy2_written     = 1'b0;
    case (kind)
      // A store of 264 cut in copy 1 of its record, after the trim area of
      // 265 was written, and the rewrites of that record into 265
      TRIM_CUT: begin
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 20, old_table);
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, 3, 20, old_entries);
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_1, 23, stored_table);
        cut_in_copy1(bank, INFO_SECTOR_1, 0, 23, old_entries);
        cut_rewrites(bank, INFO_SECTOR_1, 1, 24, old_entries);
        expected.passed_over = INFO_SECTOR_1;
        expected.active      = INFO_SECTOR_0;
        expected.chosen      = 2;
        expected.chosen_seq  = 22;
        expected.target      = INFO_SECTOR_1;
        expected.final_seq   = 24;
        expected.trim        = 1'b1;
        expected.table_value = stored_table;
        expected.entries     = old_entries;
      end

      // The store into 265 and the boot compaction into 264 were each cut
      // in copy 1, and the rewrites after each filled the sector
      BLANK_PART: begin
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_1, 1, stored_table);
        cut_in_copy1(bank, INFO_SECTOR_1, 0, 1, empty_entries);
        cut_rewrites(bank, INFO_SECTOR_1, 1, 2, empty_entries);
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 3, stored_table);
        cut_in_copy1(bank, INFO_SECTOR_0, 0, 3, empty_entries);
        cut_rewrites(bank, INFO_SECTOR_0, 1, 4, empty_entries);
        built.psect          = INFO_SECTOR_0;
        expected.passed_over = INFO_SECTOR_0;
        expected.active      = INFO_SECTOR_1;
        expected.chosen      = 0;
        expected.chosen_seq  = 1;
        expected.target      = INFO_SECTOR_0;
        expected.final_seq   = 3;
        expected.trim        = 1'b1;
        expected.table_value = stored_table;
        expected.entries     = empty_entries;
      end

      // Slot 0 of 265 has copy 2 torn and is stable, the rewrites above it
      // were cut in copy 1, and the last one keeps a copy 1 that the vote
      // accepts but that is short of the program-verify code
      STABLE_LOWER: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
        put_copy(bank, INFO_SECTOR_1, 0, 0, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 1, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 2, torn_cells(codeword, 0, 4));
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        cut_in_copy1(bank, INFO_SECTOR_1, TOP, NEWEST + 2, new_entries);
        built.last_cut       = TOP - 1;
        built.any_stable     = 1'b1;
        built.copy2_written  = 1'b1;
        expected.active      = INFO_SECTOR_1;
        expected.chosen      = TOP;
        expected.chosen_seq  = NEWEST + 2;
        expected.target      = INFO_SECTOR_0;
        expected.final_seq   = NEWEST + 4;
        expected.entries     = new_entries;
      end

      // Copy 2 written in slots 0 and 63 of 265. Copy 1 of slot 0 is
      // uncorrectable, and copy 1 of slot 63 reads right at nominal but is
      // short of the program-verify code under a torn copy 2, so no slot of
      // 265 is whole or stable.
      RESIDUAL: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
        put_copy(bank, INFO_SECTOR_1, 0, 0, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 1, broken(codeword));
        put_copy(bank, INFO_SECTOR_1, 0, 2, codeword);
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        cut_in_copy1(bank, INFO_SECTOR_1, TOP, NEWEST + 2, new_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 2, new_entries);
        put_copy(bank, INFO_SECTOR_1, TOP, 2, torn_cells(codeword, 0, 4));
        built.last_cut       = TOP - 1;
        built.copy2_written  = 1'b1;
        expected.active      = INFO_SECTOR_1;
        expected.chosen      = TOP;
        expected.chosen_seq  = NEWEST + 2;
        expected.refused     = 1'b1;
        expected.target      = INFO_SECTOR_1;
        expected.final_seq   = NEWEST + 2;
        expected.entries     = new_entries;
      end

      // The cut compaction and cut rewrites of rec_full_unstable with copy 1
      // of slot 0 short of the program-verify code, where erased cells of
      // copy 2 of a cut rewrite have drifted above the blank-check code.
      // One such cell does not make the copy written and 265 is passed
      // over. Two make it written, so 265 is refused its compaction on
      // every boot.
      DRIFTED_COPY2, TWO_CELLS_COPY2: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        cut_in_copy1(bank, INFO_SECTOR_1, 0, NEWEST + 1, new_entries);
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        cbr_tb.u_flash.force_threshold(bank, INFO_SECTOR_1, 2 * LOG_SLOTS + DRIFT_SLOT, DRIFT_CELL,
                                       DRIFT_LEVEL);
        if (kind == TWO_CELLS_COPY2) begin
          cbr_tb.u_flash.force_threshold(bank, INFO_SECTOR_1, 2 * LOG_SLOTS + DRIFT_SLOT,
                                         DRIFT_CELL + 1, DRIFT_LEVEL);
          built.cut_copy2_written = 1;
          built.copy2_written     = 1'b1;
          expected.active         = INFO_SECTOR_1;
          expected.chosen         = 0;
          expected.chosen_seq     = NEWEST + 1;
          expected.refused        = 1'b1;
          expected.target         = INFO_SECTOR_1;
          expected.final_seq      = NEWEST + 1;
          expected.entries        = new_entries;
        end else begin
          expected.passed_over   = INFO_SECTOR_1;
          expected.active        = INFO_SECTOR_0;
          expected.chosen        = TOP;
          expected.chosen_seq    = NEWEST;
          expected.compacts      = 1'b0;
          expected.target        = -1;
          expected.final_seq     = NEWEST;
          expected.entries       = old_entries;
          expected.record_slot   = 0;
        end
      end

      // The store of the cut store case, with two cells of copy 1 of slot 0
      // between the program-verify code of the stored table and its
      // nominal code plus PV_OFFSET. Read at the verify code of the program
      // engine the slot is stable, so 265 is kept and compacts into 264
      // with the table it loaded.
      TRIM_VERIFY_EDGE: begin
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 20, old_table);
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, 3, 20, old_entries);
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_1, 23, stored_table);
        codeword = cbr_tb.ref_model.record_codeword(23, old_entries);
        put_copy(bank, INFO_SECTOR_1, 0, 0, codeword);
        weak_copy(bank, INFO_SECTOR_1, 0, 1, codeword, 0, FAINT_CELLS, EDGE_LEVEL);
        cut_rewrites(bank, INFO_SECTOR_1, 1, 24, old_entries);
        built.any_stable     = 1'b1;
        expected.active      = INFO_SECTOR_1;
        expected.chosen      = 0;
        expected.chosen_seq  = 23;
        expected.target      = INFO_SECTOR_0;
        expected.final_seq   = 25;
        expected.trim        = 1'b1;
        expected.trim_sector = INFO_SECTOR_1;
        expected.table_value = stored_table;
        expected.entries     = old_entries;
      end

      // Slot 0 of 265 cut in copy 1 and the rewrites above it cut in copy
      // 1, but slot 63 has copies 0 and 1 complete and copy 2 cut in its
      // pulse. That slot alone is stable, whether its copy 2 reads blank
      // or written, so the boot compacts it into 264.
      default: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        cut_in_copy1(bank, INFO_SECTOR_1, 0, NEWEST + 1, new_entries);
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 2, new_entries);
        put_copy(bank, INFO_SECTOR_1, TOP, 1, codeword);
        if (kind == FAINT_COPY2_TOP) begin
          weak_copy(bank, INFO_SECTOR_1, TOP, 2, codeword, 0, CODE_W, EARLY_LEVEL);
        end else begin
          put_copy(bank, INFO_SECTOR_1, TOP, 2, half_torn(codeword));
          built.copy2_written = 1'b1;
        end
        built.last_cut       = TOP - 1;
        built.any_stable     = 1'b1;
        expected.active      = INFO_SECTOR_1;
        expected.chosen      = TOP;
        expected.chosen_seq  = NEWEST + 2;
        expected.target      = INFO_SECTOR_0;
        expected.final_seq   = NEWEST + 4;
        expected.entries     = new_entries;
      end
    endcase
    if (kind != TRIM_VERIFY_EDGE) expected.trim_sector = expected.target;
    expected.record_sector = expected.compacts ? expected.target
                                               : expected.active == INFO_SECTOR_0 ? INFO_SECTOR_1
                                                                                  : INFO_SECTOR_0;
    expected.record_seq    = expected.final_seq + 1;

    cbr_tb.preload_sector_random(bank, OLD_SECTOR, 32'h0800);
    cbr_tb.preload_sector_random(bank, NEW_SECTOR, 32'h0900);
    cbr_tb.preload_sector_random(bank, TABLE_SECTOR, 32'h0C00);
    cbr_tb.preload_sector_random(bank, spare_psect(0), 32'h5000);
    cbr_tb.preload_sector_random(bank, spare_psect(1), 32'h5100);
  endfunction

  // A copy that reads right at nominal and is uncorrectable at the
  // program-verify code
  function automatic void check_short(input int bank, input int psect, input int slot,
                                      input int copy, input string tag);
    cbr_ref_pkg::decode_t nominal;
    cbr_ref_pkg::decode_t verified;
    nominal  = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
        bank, psect, LOG_SLOTS * copy + slot, cbr_tb.ref_model.nominal_code(bank)));
    verified = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
        bank, psect, LOG_SLOTS * copy + slot, cbr_tb.ref_model.pv_code(bank)));
    cbr_tb.check(!nominal.single && !nominal.double_error && verified.double_error, $sformatf(
                 "%s model: copy %0d of slot %0d right at nominal, uncorrectable at verify", tag,
                 copy, slot));
  endfunction

  // Copies 0 and 1 of slot 0 of 265 read right at the program-verify code
  // of the stored table, and copy 1 is uncorrectable one code above, at its
  // nominal code plus PV_OFFSET
  function automatic void check_edge(input int bank, input string tag);
    codes_t               codes;
    cbr_ref_pkg::decode_t verified;
    cbr_ref_pkg::decode_t above;
    logic [127:0]         record;
    codes  = cbr_tb.trim_model.trimmed_codes(cbr_tb.ref_model.nominal_ref,
                                             cbr_tb.ref_model.pv_offset,
                                             cbr_tb.ref_model.ev_offset, stored_table[0]);
    record = cbr_tb.ref_model.make_record(23, old_entries);
    cbr_tb.check_eq(codes.pv + 1, codes.nominal + cbr_tb.ref_model.pv_offset, {
                    tag, " model: verify code one below nominal plus PV_OFFSET"});
    for (int copy = 0; copy < 2; copy++) begin
      verified = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
          bank, INFO_SECTOR_1, LOG_SLOTS * copy, codes.pv));
      cbr_tb.check(!verified.double_error && verified.data == record, $sformatf(
                   "%s model: copy %0d of slot 0 right at the verify code", tag, copy));
    end
    above = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
        bank, INFO_SECTOR_1, LOG_SLOTS, codes.nominal + cbr_tb.ref_model.pv_offset));
    cbr_tb.check(above.double_error, {tag, " model: copy 1 of slot 0 uncorrectable one code above"});
  endfunction

  // The slots of a built sector as the model reads them
  function automatic void check_cells(input case_e kind, input int bank, input built_t built,
                                      input string tag);
    cbr_ref_pkg::slot_result_t   slot_result;
    cbr_ref_pkg::sector_log_t    log;
    int                          rejected;
    int                          copy2_written;
    rejected      = 0;
    copy2_written = 0;
    for (int slot = 1; slot <= built.last_cut; slot++) begin
      slot_result = cbr_tb.ref_model.read_slot(bank, slot, built.psect);
      if (!slot_result.blank && !slot_result.accepted) rejected++;
      if (slot_result.copy2_written) copy2_written++;
    end
    cbr_tb.check_eq(rejected, built.last_cut, {tag, " model: cut rewrites written and rejected"});
    cbr_tb.check_eq(copy2_written, built.cut_copy2_written, {
                    tag, " model: copies 2 of the cut rewrites written"});

    log = cbr_tb.ref_model.sector_log(bank, built.psect);
    cbr_tb.check(log.full && !log.any_whole, {tag, " model: sector full, no slot whole"});
    cbr_tb.check_eq(log.any_stable, built.any_stable, {tag, " model: a slot stable"});
    cbr_tb.check_eq(log.copy2_written, built.copy2_written, {tag, " model: a copy 2 written"});

    slot_result = cbr_tb.ref_model.read_slot(bank, 0, built.psect);
    case (kind)
      STABLE_LOWER: begin
        cbr_tb.check(slot_result.accepted && slot_result.stable && !slot_result.whole
                     && slot_result.copy2_written, {
                     tag, " model: slot 0 stable with copy 2 written, not whole"});
      end
      RESIDUAL: begin
        cbr_tb.check(slot_result.accepted && !slot_result.stable && !slot_result.whole
                     && slot_result.copy2_written, {
                     tag, " model: slot 0 accepted with copy 2 written, neither whole nor stable"});
      end
      TRIM_VERIFY_EDGE: begin
        cbr_tb.check(slot_result.accepted && !slot_result.clean && slot_result.stable
                     && !slot_result.copy2_written, {
                     tag, " model: slot 0 accepted and stable, not clean"});
        check_edge(bank, tag);
      end
      default: begin
        cbr_tb.check(slot_result.accepted && !slot_result.clean && !slot_result.stable
                     && !slot_result.copy2_written, {
                     tag, " model: slot 0 accepted, neither clean nor stable"});
        check_short(bank, built.psect, 0, 1, tag);
      end
    endcase

    if (built.last_cut < TOP) begin
      slot_result = cbr_tb.ref_model.read_slot(bank, TOP, built.psect);
      cbr_tb.check(slot_result.accepted && !slot_result.whole, {
                   tag, " model: slot 63 accepted, not whole"});
      cbr_tb.check_eq(slot_result.stable, kind inside {FAINT_COPY2_TOP, TORN_COPY2_TOP}, {
                      tag, " model: slot 63 stable"});
      cbr_tb.check_eq(slot_result.copy2_written, kind inside {RESIDUAL, TORN_COPY2_TOP}, {
                      tag, " model: copy 2 of slot 63 written"});
      if (kind inside {STABLE_LOWER, RESIDUAL}) check_short(bank, built.psect, TOP, 1, tag);
    end
    if (kind == BLANK_PART) begin
      cbr_tb.check(cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1).accepted, {
                   tag, " model: slot 0 of 265 accepted"});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] pe_register(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 4'd0};
  endfunction

  task automatic user_command(input int bank, input bit erase, input logic [DATA_W-1:0] data,
                              input bit expect_refused, input string tag);
    logic [31:0] status;
    logic        slverr;
    cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_ADDR_OFFSET, bank),
                      (32'(USER_SECTOR) << cbr_regs_pkg::PE_ADDR_SECT_LSB) | 32'(USER_LINE), 1'b0,
                      {tag, " PE_ADDR"});
    for (int word = 0; word < 4; word++) begin
      cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word),
                        data[32*word+:32], 1'b0, {tag, " PE_DATA"});
    end
    cbr_tb.u_apb.write(pe_register(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
                       cbr_regs_pkg::PE_CTRL_START_MASK
                       | (erase ? cbr_regs_pkg::PE_CTRL_OP_MASK : 32'd0), 4'hF, slverr);
    cbr_tb.check_eq(slverr, expect_refused, {tag, expect_refused ? " start refused" : " start"});
    if (slverr !== 1'b0) return;
    cbr_tb.disturb_pe_wait(bank, status, tag);
    cbr_tb.check_eq(status[cbr_regs_pkg::PE_STATUS_STATUS_LSB+:3], PE_OK, {tag, " status OK"});
  endtask

  task automatic check_mapping(input int bank, input string tag);
    int sectors[3] = '{OLD_SECTOR, NEW_SECTOR, TABLE_SECTOR};
    int cycles;
    foreach (sectors[index]) begin
      for (int word = 0; word < 4; word++) begin
        cbr_tb.host_read_check(host_addr(bank, sectors[index], HOST_LINE) | 32'(4 * word), tag,
                               1'b0, 3'd2, cycles);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks after a boot
  // ---------------------------------------------------------------------------
  task automatic check_boot(input int bank, input string tag);
    cbr_tb.rec_check_boot_state(bank, tag);
    cbr_tb.refresh_check_table(bank, cbr_tb.ref_model.spare_table[bank], tag);
    cbr_tb.trim_check_table(bank, tag);
  endtask

  // The model's decision for the built cells against the rule
  function automatic void check_decision(input int bank, input outcome_t expected,
                                         input string tag);
    cbr_tb.check_eq(cbr_tb.ref_model.passed_over[bank], expected.passed_over, {
                    tag, " model: passed-over sector"});
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], expected.active, {
                    tag, " model: active sector"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], expected.chosen, {tag, " model: chosen slot"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], expected.chosen_seq, {
                    tag, " model: chosen number"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_compact[bank], expected.compacts, {
                    tag, " model: the boot compacts"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_compact_refused[bank], expected.refused, {
                    tag, " model: compaction refused"});
    cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == expected.entries, {tag, " model: mapping"});
    cbr_tb.check_eq(cbr_tb.trim_model.in_use[bank], expected.trim, {tag, " model: trim table"});
    if (expected.trim) begin
      cbr_tb.check_eq(cbr_tb.trim_model.boot_sector[bank], expected.trim_sector, {
                      tag, " model: sector of the loaded trim table"});
    end
    cbr_tb.check_eq(cbr_tb.ref_model.boot_clear[bank],
                    expected.compacts ? -1 : expected.passed_over, {tag, " model: cleared sector"});
    if (expected.compacts && !expected.refused) begin
      cbr_tb.check_eq(cbr_tb.ref_model.boot_rewrite_seq[bank], expected.final_seq, {
                      tag, " model: compaction number"});
    end
  endfunction

  // The target of the compaction holds its trim area and the record in
  // slot 0 and nothing above it
  function automatic void check_compacted(input int bank, input outcome_t expected,
                                          input string tag);
    cbr_ref_pkg::slot_result_t slot_result;
    area_t                     area;
    int                        written;
    slot_result = cbr_tb.ref_model.read_slot(bank, 0, expected.target);
    cbr_tb.check(slot_result.clean, {tag, " compacted slot 0 clean"});
    cbr_tb.check_eq(slot_result.voted, cbr_tb.ref_model.make_record(expected.final_seq,
                                                                    expected.entries), {
                    tag, " compacted slot 0"});
    written = 0;
    for (int slot = 1; slot < LOG_SLOTS; slot++) begin
      if (!cbr_tb.ref_model.read_slot(bank, slot, expected.target).blank) written++;
    end
    cbr_tb.check_eq(written, 0, {tag, " slots 1 to 63 of the target blank"});
    area = cbr_tb.trim_model.read_area(cbr_tb.ref_model, bank, expected.target);
    if (expected.trim) begin
      cbr_tb.check(area.accepted, {tag, " trim area of the target accepted"});
      cbr_tb.check_eq(area.word, cbr_tb.trim_model.make_word(expected.final_seq,
                                                             expected.table_value), {
                      tag, " trim area of the target"});
    end else begin
      for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
        cbr_tb.check_eq(cbr_tb.ref_model.read_cells(bank, expected.target, line,
                                                    cbr_tb.ref_model.blank_code(bank)),
                        {CODE_W{1'b1}}, $sformatf("%s trim line %0d of the target blank", tag,
                                                 line));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // After the boot
  // ---------------------------------------------------------------------------
  // User erase and program, a record write where the rule puts it, and a
  // boot that keeps it. After a compaction that is slot 1 of the target,
  // after a pass-over alone it is a compaction into the cleared sector.
  task automatic bank_works(input int bank, input outcome_t expected, input string tag);
    logic [DATA_W-1:0] data;
    logic [      31:0] status;
    logic [       9:0] entries[SPARES];
    int                cycles;
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    user_command(bank, 1'b1, data, 1'b0, {tag, " user erase"});
    user_command(bank, 1'b0, data, 1'b0, {tag, " user program"});
    cbr_tb.check_eq(cbr_tb.ref_model.host_line(host_addr(bank, USER_SECTOR, USER_LINE)).data,
                    data, {tag, " model: line programmed"});
    for (int word = 0; word < 4; word++) begin
      cbr_tb.host_read_check(host_addr(bank, USER_SECTOR, USER_LINE) | 32'(4 * word), {
                             tag, " programmed line"}, 1'b0, 3'd2, cycles);
    end

    entries    = expected.entries;
    entries[1] = {2'd1, 8'(TABLE_SECTOR)};
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(bank),
                    expected.compacts ? expected.record_slot : -1, {
                    tag, " model: slot of the record write"});
    cbr_tb.check(cbr_tb.ref_model.compaction_allowed(bank), {
                 tag, " model: compaction erase allowed"});
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(bank, entries);
    cbr_tb.rec_wait_done(bank, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " record write committed"});
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
    cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == expected.record_sector
                 && cbr_tb.ref_model.boot_slot[bank] == expected.record_slot
                 && cbr_tb.ref_model.boot_seq[bank] == (expected.record_seq & 12'hFFF)
                 && cbr_tb.ref_model.spare_table[bank] == entries, {
                 tag, " model: record where the rule puts it"});
    cbr_tb.check_log_state(bank, expected.record_sector, expected.record_seq,
                           expected.record_slot + 1, expected.compacts, entries, {
                           tag, " record write"});
    check_mapping(bank, {tag, " record write"});

    cbr_tb.trim_power_on(STEADY);
    check_boot(bank, {tag, " next boot"});
    cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == expected.record_sector
                 && cbr_tb.ref_model.boot_slot[bank] == expected.record_slot
                 && !cbr_tb.ref_model.boot_rewrite[bank]
                 && cbr_tb.ref_model.passed_over[bank] < 0, {
                 tag, " next boot model: record kept without a rewrite"});
    check_mapping(bank, {tag, " next boot"});
  endtask

  // The record error on every boot, with both sectors left as they are
  task automatic bank_locked(input int bank, input outcome_t expected, input string tag);
    logic [31:0] status;
    int          erases[2];
    for (int boot = 0; boot < LOCKED_BOOTS; boot++) begin
      string boot_tag;
      boot_tag = $sformatf("%s locked boot %0d", tag, boot);
      if (boot > 0) begin
        for (int index = 0; index < 2; index++) begin
          erases[index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
        end
        cbr_tb.trim_power_on(STEADY);
        check_boot(bank, boot_tag);
        check_decision(bank, expected, boot_tag);
        for (int index = 0; index < 2; index++) begin
          cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index], erases[index],
                          $sformatf("%s: no erase of %0d", boot_tag, INFO_SECTOR_0 + index));
        end
      end
      check_mapping(bank, boot_tag);
      user_command(bank, 1'b1, '1, 1'b1, {boot_tag, " user erase"});
      cbr_tb.test_mode_on();
      cbr_tb.rec_write_start(bank, old_entries);
      cbr_tb.rec_wait_done(bank, status, TIMEOUT);
      cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                      | cbr_regs_pkg::REC_STATUS_ERROR_MASK, {boot_tag, " record write fails"});
      cbr_tb.rec_check_boot_state(bank, {boot_tag, " after the record write"});
    end
    cbr_tb.check(cbr_tb.ref_model.read_slot(bank, TOP, INFO_SECTOR_0).clean, {
                 tag, " slot 63 of 264 kept"});
    cbr_tb.check(cbr_tb.ref_model.read_slot(bank, expected.chosen, INFO_SECTOR_1).accepted, {
                 tag, " chosen slot of 265 kept"});
  endtask

  // ---------------------------------------------------------------------------
  // One case on one bank
  // ---------------------------------------------------------------------------
  task automatic run_case(input case_e kind, input int bank);
    outcome_t expected;
    built_t   built;
    string    tag;
    int       erases[2];
    int       erased;
    tag = $sformatf("%s bank %0d", case_text(kind), bank);
    cbr_tb.u_flash.preload_sector_erased(1 - bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(1 - bank, INFO_SECTOR_1);
    cbr_tb.preload_log(1 - bank, INFO_SECTOR_0, 0, 1, 1, old_entries);
    build_case(kind, bank, expected, built);
    check_cells(kind, bank, built, tag);
    for (int index = 0; index < 2; index++) begin
      erases[index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
    end

    cbr_tb.trim_power_on(STEADY);
    check_boot(1 - bank, {tag, " other bank"});
    check_boot(bank, {tag, " boot"});
    check_decision(bank, expected, tag);
    cbr_tb.note($sformatf("%s: active %0d, chosen slot %0d, passed over %0d, compacts %0d, refused %0d",
                          tag, cbr_tb.ref_model.active_sector[bank],
                          cbr_tb.ref_model.boot_slot[bank], cbr_tb.ref_model.passed_over[bank],
                          cbr_tb.ref_model.boot_compact[bank],
                          cbr_tb.ref_model.boot_compact_refused[bank]));
    if (expected.refused) begin
      bank_locked(bank, expected, tag);
      return;
    end
    if (expected.compacts) begin
      check_compacted(bank, expected, tag);
      erased = expected.target;
    end else begin
      erased = expected.passed_over;
      cbr_tb.check(cbr_tb.ref_model.erase_verified(bank, erased), {
                   tag, " passed-over sector erased by the boot"});
    end
    cbr_tb.check(cbr_tb.rf_erase_rises[bank][erased] > erases[erased-INFO_SECTOR_0], $sformatf(
                 "%s: erase pulse on %0d", tag, erased));
    cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+INFO_SECTOR_1-erased],
                    erases[INFO_SECTOR_1-erased], $sformatf(
                    "%s: no erase pulse on %0d", tag, INFO_SECTOR_0 + INFO_SECTOR_1 - erased));
    check_mapping(bank, {tag, " boot"});
    bank_works(bank, expected, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_tb.begin_test("rec_pass_over");

    // Erased cells without the weak tail, which can reach the blank-check
    // code and make a blank copy 2 read written. Such cells are planted by
    // their own cases.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) begin
      old_entries[spare]   = '0;
      new_entries[spare]   = '0;
      empty_entries[spare] = '0;
    end
    old_entries[0] = {2'd1, 8'(OLD_SECTOR)};
    new_entries[0] = {2'd1, 8'(NEW_SECTOR)};
    old_table      = uniform_table(20, 30, 1, 1, 0);
    stored_table   = uniform_table(25, 28, 2, 1, 0);

    for (int bank = 0; bank < 2; bank++) begin
      for (int kind = TRIM_CUT; kind <= TRIM_VERIFY_EDGE; kind++) run_case(case_e'(kind), bank);
    end
    cbr_tb.finish();
  end

endmodule
