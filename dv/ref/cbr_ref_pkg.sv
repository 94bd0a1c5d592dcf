// =============================================================================
// cbr_ref_pkg.sv : transaction-level reference model of the subsystem
// =============================================================================

package cbr_ref_pkg;
  import cbr_pkg::*;
  import cbr_flash_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Result records
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] corrected;
    bit                single;
    bit                double_error;
    logic [SYND_W-1:0] syndrome;
    int                bits;
    logic [SYND_W-1:0] s3;
  } decode_t;

  typedef struct {
    logic [31:0]       data;
    logic              resp;
    bit                hit;
    bit                single;
    bit                double_error;
    logic [SYND_W-1:0] syndrome;
    int                bits;
    logic [SYND_W-1:0] s3;
    int                latency;
    int                psect;
  } host_result_t;

  typedef struct {
    bit blank;
    bit accepted;
    bit clean;
    bit whole;
    bit stable;
    bit copy2_written;
    logic [127:0] voted;
  } slot_result_t;

  // One information sector as the boot reads it. chosen is the highest
  // accepted slot, -1 for none, and first_seq the number of the lowest.
  typedef struct {
    int         chosen;
    int         seq_number;
    int         highest;
    int         first_seq;
    bit         rewrite;
    bit         chosen_clean;
    bit         any_whole;
    bit         any_stable;
    bit         copy2_written;
    bit         full;
    bit         slot0_blank;
    bit         trim_blank;
    ecc_mode_e  chosen_mode;
    logic [9:0] table_value[SPARES];
  } sector_log_t;

  // ---------------------------------------------------------------------------
  // Spare states and refresh outcomes
  // ---------------------------------------------------------------------------
  localparam logic [1:0] SPARE_FREE = 2'd0;
  localparam logic [1:0] SPARE_MAPPED = 2'd1;
  localparam logic [1:0] SPARE_RETIRED = 2'd2;
  localparam logic [1:0] SPARE_HOME = 2'd3;

  typedef enum int {
    REFRESH_OK            = 0,
    REFRESH_NO_SPARE      = 1,
    REFRESH_UNCORRECTABLE = 2,
    REFRESH_RECORD_ERROR  = 3,
    REFRESH_REFUSED       = 4,
    REFRESH_FAILED_READ   = 5,
    REFRESH_KEPT_ON_SPARE = 6,
    REFRESH_DROPPED       = 7
  } refresh_status_e;

  // Erase of a refresh that ends in an HV time-out
  typedef enum int {
    TIMEOUT_NONE        = 0,
    TIMEOUT_SPARE_ERASE = 1,
    TIMEOUT_MAIN_ERASE  = 2
  } refresh_timeout_e;

  // Faults a test has set up for one refresh. A failing spare fails its
  // erase, its program or its read-back, which all end the same way.
  typedef struct {
    bit [7:0]         failing_spares;
    bit               main_fails;
    int               source_double;
    int               back_double;
    int               record_fail;
    int               candidate_sector;
    refresh_timeout_e hv_timeout;
  } refresh_faults_t;

  // record_table[n] is the table of the n-th committed record, final_table
  // the table in force at the end. spare and fail_line are -1 when unset.
  typedef struct {
    refresh_status_e status;
    int              lsect;
    int              source;
    int              spare;
    int              retired;
    int              fail_line;
    int              records;
    logic [9:0]      record_table[2][8];
    logic [9:0]      final_table[8];
    int              last_spare;
    bit              candidate;
    int              cleared_sector;
  } refresh_predict_t;

  class cbr_ref_model;

    // -------------------------------------------------------------------------
    // Configuration mirrored from the registers
    // -------------------------------------------------------------------------
    int rd_wait = int'(RD_WAIT_RESET);
    int nominal_ref = int'(NOMINAL_REF_RESET);
    int ev_offset = int'(EV_OFFSET_RESET);
    int pv_offset = int'(PV_OFFSET_RESET);

    // -------------------------------------------------------------------------
    // Temperature trim: effective codes per bank and the temperature term
    // -------------------------------------------------------------------------
    bit trimmed[NUM_BANKS];
    int trim_nominal[NUM_BANKS];
    int trim_pv[NUM_BANKS];
    int trim_ev[NUM_BANKS];
    int trim_blank[NUM_BANKS];
    real temp_reference = 100.0;
    real temp_prog_coefficient = 0.0;
    real temp_erased_coefficient = 0.0;
    real temp_split = 128.0;
    int temp_code = 100;

    // -------------------------------------------------------------------------
    // SECDED tables
    // -------------------------------------------------------------------------
    // position[b] is the Hamming position of codeword bit b (0 for the overall
    // parity bit), bit_at[p] the codeword bit at position p.
    int position[CODE_W];
    int bit_at[CODE_W];
    logic [CHECK_W-1:0] mask;

    // -------------------------------------------------------------------------
    // Remap and record state
    // -------------------------------------------------------------------------
    int phys_of[NUM_BANKS][MAIN_SECTORS];
    logic [9:0] spare_table[NUM_BANKS][SPARES];
    int boot_slot[NUM_BANKS];
    int boot_seq[NUM_BANKS];
    bit boot_rewrite[NUM_BANKS];
    bit boot_compact[NUM_BANKS];
    bit boot_compact_refused[NUM_BANKS];
    int boot_rewrite_seq[NUM_BANKS];
    bit boot_settle[NUM_BANKS];
    bit log_rewrite[NUM_BANKS];
    bit log_compact[NUM_BANKS];
    bit log_refused[NUM_BANKS];

    // Erase of a compaction allowed by the log that the last boot found,
    // the sector it passed over and the sector its clear erases, -1 for
    // none
    bit erase_allowed[NUM_BANKS];
    int passed_over[NUM_BANKS];
    int boot_clear[NUM_BANKS];
    bit other_accepted[NUM_BANKS];
    bit other_slot0_blank[NUM_BANKS];
    bit other_trim_blank[NUM_BANKS];
    int highest_nonblank[NUM_BANKS];
    int active_sector[NUM_BANKS];
    int refresh_last_spare[NUM_BANKS];

    // REC_MODE of each bank: the mode of the chosen record after a boot, and
    // the mode of the next record, set with it at the boot and by the tests
    // that write REC_MODE.STORE.
    ecc_mode_e mode_use[NUM_BANKS];
    ecc_mode_e mode_store[NUM_BANKS];

    // The mode in use as a flag, read by the host-read model
    bit bch_mode[NUM_BANKS];

    // Information sector whose trim word the last boot took, -1 for none.
    // The testbench sets it from the trim model at every reset release.
    int trim_sector[NUM_BANKS];

    // -------------------------------------------------------------------------
    // Line buffers, two per bank with logical tags
    // -------------------------------------------------------------------------
    bit buf_valid[NUM_BANKS][2];
    int buf_tag[NUM_BANKS][2];
    int buf_lru[NUM_BANKS];
    logic [DATA_W-1:0] buf_data[NUM_BANKS][2];

    // -------------------------------------------------------------------------
    // Host ECC log
    // -------------------------------------------------------------------------
    int corr_count;
    logic [HADDR_W-1:0] corr_addr;
    int uncorr_count;
    logic [HADDR_W-1:0] uncorr_addr;
    logic [SYND_W-1:0] uncorr_syndrome;
    int corr_bits;
    logic [SYND_W-1:0] uncorr_s3;

    int unsigned seed;

    function new(input int unsigned seed_value = 1);
      seed = seed_value;
      build_code();
      self_check();
      clear_buffers();
      clear_log();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int sector = 0; sector < MAIN_SECTORS; sector++) phys_of[bank][sector] = sector;
        for (int spare = 0; spare < SPARES; spare++) spare_table[bank][spare] = '0;
        boot_slot[bank]            = -1;
        boot_seq[bank]             = 0;
        boot_rewrite[bank]         = 1'b0;
        boot_compact[bank]         = 1'b0;
        boot_compact_refused[bank] = 1'b0;
        boot_rewrite_seq[bank]     = 0;
        boot_settle[bank]          = 1'b0;
        erase_allowed[bank]        = 1'b1;
        passed_over[bank]          = -1;
        boot_clear[bank]           = -1;
        trim_sector[bank]          = -1;
        highest_nonblank[bank]     = -1;
        active_sector[bank]        = int'(PSECT_INFO_BASE);
        refresh_last_spare[bank]   = SPARES - 1;
        trimmed[bank]              = 1'b0;
        mode_use[bank]             = MODE_SECDED;
        mode_store[bank]           = MODE_SECDED;
        bch_mode[bank]             = 1'b0;
      end
      void'($value$plusargs("temp_ref=%f", temp_reference));
      void'($value$plusargs("temp_prog_coef=%f", temp_prog_coefficient));
      void'($value$plusargs("temp_erased_coef=%f", temp_erased_coefficient));
      void'($value$plusargs("temp_split=%f", temp_split));
    endfunction

    // =========================================================================
    // Effective codes
    // =========================================================================
    function int nominal_code(input int bank);
      return trimmed[bank] ? trim_nominal[bank] : nominal_ref;
    endfunction

    function int pv_code(input int bank);
      return trimmed[bank] ? trim_pv[bank] : (nominal_ref + pv_offset > 255 ? 255 : nominal_ref + pv_offset);
    endfunction

    function int ev_code(input int bank);
      return trimmed[bank] ? trim_ev[bank] : (nominal_ref < ev_offset ? 0 : nominal_ref - ev_offset);
    endfunction

    function int blank_code(input int bank);
      return trimmed[bank] ? trim_blank[bank]
          : (nominal_ref < ev_offset / 2 ? 0 : nominal_ref - ev_offset / 2);
    endfunction

    function void set_trimmed_codes(input int bank, input bit on, input int nominal, input int pv,
                                    input int ev, input int blank);
      trimmed[bank]      = on;
      trim_nominal[bank] = nominal;
      trim_pv[bank]      = pv;
      trim_ev[bank]      = ev;
      trim_blank[bank]   = blank;
    endfunction

    function void set_temperature_model(input real prog_coefficient, input real erased_coefficient,
                                        input real reference_code, input real split);
      temp_prog_coefficient   = prog_coefficient;
      temp_erased_coefficient = erased_coefficient;
      temp_reference          = reference_code;
      temp_split              = split;
    endfunction

    function void set_temperature(input int code);
      temp_code = code;
    endfunction

    // Threshold a read sees, from the stored threshold of the macro model
    function real read_threshold(input int bank, input int psect, input int line, input int index);
      real stored;
      real coefficient;
      stored = fm_threshold(bank, psect, line, index);
      coefficient = stored >= temp_split ? temp_prog_coefficient : temp_erased_coefficient;
      return stored + coefficient * (real'(temp_code) - temp_reference);
    endfunction

    function bit temperature_on();
      return real'(temp_code) != temp_reference
          && (temp_prog_coefficient != 0.0 || temp_erased_coefficient != 0.0);
    endfunction

    // =========================================================================
    // SECDED
    // =========================================================================
    function void build_code();
      int next_position;
      for (int index = 0; index < CODE_W; index++) bit_at[index] = -1;
      next_position = 3;
      for (int index = 0; index < DATA_W; index++) begin
        while ((next_position & (next_position - 1)) == 0) next_position++;
        position[index] = next_position;
        bit_at[next_position] = index;
        next_position++;
      end
      for (int check = 0; check < 8; check++) begin
        position[DATA_W+check] = 1 << check;
        bit_at[1<<check] = DATA_W + check;
      end
      position[CODE_W-1] = 0;
      mask = ~linear_check({DATA_W{1'b1}});
    endfunction

    function logic [CHECK_W-1:0] linear_check(input logic [DATA_W-1:0] data);
      logic [CHECK_W-1:0] check;
      int                 accumulated;
      accumulated = 0;
      for (int index = 0; index < DATA_W; index++) begin
        if (data[index]) accumulated ^= position[index];
      end
      check[7:0] = accumulated[7:0];
      check[8]   = ^{data, check[7:0]};
      return check;
    endfunction

    function logic [CODE_W-1:0] encode(input logic [DATA_W-1:0] data);
      return {linear_check(data) ^ mask, data};
    endfunction

    function decode_t decode(input logic [CODE_W-1:0] codeword);
      decode_t              result;
      logic    [CODE_W-1:0] linear;
      int                   accumulated;
      bit                   parity;
      linear      = codeword ^ {mask, {DATA_W{1'b0}}};
      accumulated = 0;
      parity      = 1'b0;
      for (int index = 0; index < CODE_W; index++) begin
        if (linear[index]) begin
          accumulated ^= position[index];
          parity ^= 1'b1;
        end
      end
      result.syndrome     = {parity, accumulated[7:0]};
      result.corrected    = codeword;
      result.single       = 1'b0;
      result.double_error = 1'b0;
      result.s3           = '0;
      if (parity) begin
        if (accumulated == 0) begin
          result.corrected[CODE_W-1] = ~codeword[CODE_W-1];
          result.single = 1'b1;
        end else if (accumulated < CODE_W && bit_at[accumulated] >= 0) begin
          result.corrected[bit_at[accumulated]] = ~codeword[bit_at[accumulated]];
          result.single = 1'b1;
        end else begin
          result.double_error = 1'b1;
        end
      end else if (accumulated != 0) begin
        result.double_error = 1'b1;
      end
      result.data = result.corrected[DATA_W-1:0];
      result.bits = int'(result.single);
      return result;
    endfunction

    // Known answers: the CRC values are those of zlib for the same 12 bytes.
    function void self_check();
      decode_t result;
      if (crc32(
              96'hA001_1011_1213_1415_1617_1819
          ) != 32'h8C3C_1F38 || crc32(
              96'h0
          ) != 32'h7BD5_C66F || crc32(
              {96{1'b1}}
          ) != 32'hBB99_FF8A) begin
        $error("reference model CRC-32 disagrees with zlib");
      end
      if (encode({DATA_W{1'b1}}) != {CODE_W{1'b1}}) begin
        $error("reference model: erased line is not a codeword");
      end
      for (int index = 0; index < CODE_W; index++) begin
        result =
            decode(encode(128'h0123_4567_89AB_CDEF_0F1E_2D3C_4B5A_6978) ^ (CODE_W'(1) << index));
        if (!result.single || result.data != 128'h0123_4567_89AB_CDEF_0F1E_2D3C_4B5A_6978) begin
          $error("reference model: single error on bit %0d not corrected", index);
        end
        result =
            decode({CODE_W{1'b1}} ^ (CODE_W'(1) << index) ^ (CODE_W'(1) << ((index + 1) % CODE_W)));
        if (!result.double_error) begin
          $error("reference model: double error on bits %0d, %0d not detected", index,
                 (index + 1) % CODE_W);
        end
      end
    endfunction

    // =========================================================================
    // CRC-32 and records
    // =========================================================================
    // Reflected polynomial, initial value and final XOR of zlib, over the 12
    // bytes of bits 127:32, most significant byte first.
    function logic [31:0] crc32(input logic [95:0] body);
      logic [31:0] crc;
      logic [ 7:0] value;
      crc = 32'hFFFF_FFFF;
      for (int byte_index = 0; byte_index < 12; byte_index++) begin
        value = body[95-8*byte_index-:8];
        crc ^= {24'd0, value};
        for (int step = 0; step < 8; step++) begin
          crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
        end
      end
      return ~crc;
    endfunction

    // Record type of a mode, 0xA for SECDED and 0xB for BCH
    function logic [3:0] record_type(input ecc_mode_e mode);
      return mode == MODE_BCH ? 4'hB : 4'hA;
    endfunction

    // Mode carried by an accepted record
    function ecc_mode_e record_mode(input logic [127:0] record);
      return record[127:124] == 4'hB ? MODE_BCH : MODE_SECDED;
    endfunction

    // entries[i] is {state[1:0], lsect[7:0]} of spare i
    function logic [127:0] make_record(input int sequence_number,
                                       input logic [9:0] entries[SPARES],
                                       input ecc_mode_e mode = MODE_SECDED);
      logic [127:0] record;
      record[127:124] = record_type(mode);
      record[123:112] = sequence_number[11:0];
      for (int spare = 0; spare < SPARES; spare++) record[32+10*spare+:10] = entries[spare];
      record[31:0] = crc32(record[127:32]);
      return record;
    endfunction

    function bit record_accepted(input logic [127:0] record);
      logic [1:0] state_a;
      logic [1:0] state_b;
      if ($isunknown(record)) return 1'b0;
      if (record[127:124] != 4'hA && record[127:124] != 4'hB) return 1'b0;
      if (record[31:0] != crc32(record[127:32])) return 1'b0;
      for (int spare = 0; spare < SPARES; spare++) begin
        state_a = record[32+10*spare+8+:2];
        for (int other = spare + 1; other < SPARES; other++) begin
          state_b = record[32+10*other+8+:2];
          if (state_in_use(state_a) && state_in_use(state_b) &&
              record[32+10*spare+:8] == record[32+10*other+:8]) begin
            return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // Codeword of a record line, ready for preload_line.
    function logic [CODE_W-1:0] record_codeword(input int sequence_number,
                                                input logic [9:0] entries[SPARES],
                                                input ecc_mode_e mode = MODE_SECDED);
      return encode(make_record(sequence_number, entries, mode));
    endfunction

    // =========================================================================
    // Cells
    // =========================================================================
    function logic [CODE_W-1:0] read_cells(input int bank, input int psect, input int line,
                                           input int code);
      bit [CODE_W-1:0] data;
      if (temperature_on()) begin
        for (int index = 0; index < CODE_W; index++) begin
          data[index] = read_threshold(bank, psect, line, index) < real'(code);
        end
        return data;
      end
      fm_read_line(bank, psect, line, code, 0.0, data);
      return data;
    endfunction

    // =========================================================================
    // Record log at boot
    // =========================================================================
    function slot_result_t read_slot(input int bank, input int slot,
                                     input int psect = int'(PSECT_INFO_BASE));
      slot_result_t result;
      logic [CODE_W-1:0] erased_view;
      decode_t copies[RECORD_COPIES];
      decode_t verified;
      int programmed[RECORD_COPIES];
      result.blank = 1'b1;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        erased_view = read_cells(bank, psect, LOG_SLOTS * copy + slot, blank_code(bank));
        programmed[copy] = 0;
        for (int index = 0; index < CODE_W; index++) begin
          if (!erased_view[index]) programmed[copy]++;
        end
        if (programmed[copy] > 0) result.blank = 1'b0;
      end

      // One programmed cell can be an erased cell disturbed past the
      // blank-check code, so copy 2 counts as written from two on.
      result.copy2_written = programmed[2] >= 2;
      result.accepted      = 1'b0;
      result.clean         = 1'b0;
      result.whole         = 1'b0;
      result.stable        = 1'b0;
      result.voted         = '1;
      if (result.blank) return result;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        copies[copy] = decode(read_cells(bank, psect, LOG_SLOTS * copy + slot, nominal_code(bank)));
      end
      result.voted = (copies[0].data & copies[1].data) | (copies[0].data & copies[2].data)
                   | (copies[1].data & copies[2].data);
      result.accepted = record_accepted(result.voted);
      result.clean = 1'b1;
      result.whole = 1'b1;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        if (copies[copy].single || copies[copy].double_error || copies[copy].data != result.voted) begin
          result.clean = 1'b0;
        end
        if (copies[copy].double_error || copies[copy].data != result.voted) result.whole = 1'b0;
      end

      // Stable is measured at the program-verify code. A copy that reads
      // right there has at most one programmed cell below that code, so it
      // reads the same at nominal on every later boot.
      result.stable = 1'b1;
      for (int copy = 0; copy < 2; copy++) begin
        verified = decode(read_cells(bank, psect, LOG_SLOTS * copy + slot, pv_code(bank)));
        if (verified.double_error || verified.data != result.voted) result.stable = 1'b0;
      end
      return result;
    endfunction

    // Log of one sector. A slot counts as whole or stable only when its
    // record is accepted.
    function sector_log_t sector_log(input int bank, input int psect);
      sector_log_t  log;
      slot_result_t result;
      bit           any_nonblank;
      log.first_seq     = -1;
      log.chosen        = -1;
      log.seq_number    = 0;
      log.highest       = -1;
      log.chosen_clean  = 1'b1;
      log.any_whole     = 1'b0;
      log.any_stable    = 1'b0;
      log.copy2_written = 1'b0;
      log.slot0_blank   = 1'b1;
      log.chosen_mode   = MODE_SECDED;
      any_nonblank      = 1'b0;
      for (int spare = 0; spare < SPARES; spare++) log.table_value[spare] = '0;
      for (int slot = 0; slot < LOG_SLOTS; slot++) begin
        result = read_slot(bank, slot, psect);
        if (result.copy2_written) log.copy2_written = 1'b1;
        if (result.blank) continue;
        if (slot == 0) log.slot0_blank = 1'b0;
        any_nonblank = 1'b1;
        log.highest  = slot;
        if (!result.accepted) continue;
        if (log.first_seq < 0) log.first_seq = int'(result.voted[123:112]);
        if (result.whole) log.any_whole = 1'b1;
        if (result.stable) log.any_stable = 1'b1;
        log.chosen       = slot;
        log.seq_number   = int'(result.voted[123:112]);
        log.chosen_clean = result.clean;
        log.chosen_mode  = record_mode(result.voted);
        for (int spare = 0; spare < SPARES; spare++) begin
          log.table_value[spare] = result.voted[32+10*spare+:10];
        end
      end
      log.full    = log.highest == LOG_SLOTS - 1;
      log.rewrite = any_nonblank && (log.chosen < 0 || !log.chosen_clean || log.highest > log.chosen);

      // trim area, lines 192 to 197
      log.trim_blank = 1'b1;
      for (int line = 3 * LOG_SLOTS; line < 3 * LOG_SLOTS + 6; line++) begin
        if (read_cells(bank, psect, line, blank_code(bank)) != {CODE_W{1'b1}}) begin
          log.trim_blank = 1'b0;
        end
      end
      return log;
    endfunction

    // Conditions 1 to 3 of a compaction erase, from the active sector alone
    function bit log_keeps_record(input sector_log_t log);
      return log.highest < 0 || log.any_whole || log.any_stable;
    endfunction

    // A full sector that can hold no committed record: no slot whole or
    // stable and no copy 2 written anywhere
    function bit never_committed(input sector_log_t log);
      return log.full && !log.any_whole && !log.any_stable && !log.copy2_written;
    endfunction

    // Sequence a is newer than b when it is ahead by 1 to 2047, modulo 4096.
    function bit sequence_newer(input int a, input int b);
      int ahead;
      ahead = (a - b) & 12'hFFF;
      return ahead >= 1 && ahead <= 2047;
    endfunction

    // Both information sectors are loaded. The sector whose chosen record is
    // newer is active, and with no accepted record at all sector 264 is. Equal
    // numbers go to the sector whose lowest accepted record is newer.
    //
    // That newer sector is passed over when it never committed a record and
    // the other one holds an accepted record. The other sector is then
    // active with its own chosen record, and the passed-over one is erased
    // by the clear or by the finish of its cut compaction.
    //
    // A rewrite with no blank slot left is a compaction with the chosen
    // number plus two. Every compaction erase needs a whole or stable slot
    // in the active sector, a blank active sector, or another sector with
    // no accepted record or erased by this boot. Otherwise the rewrite is
    // refused with the record error.
    //
    // A trim word taken from the other sector makes the boot compact into
    // that sector, ending with the number plus two. Without the erase
    // condition the rewrite comes first and leaves a whole record, unless
    // it is itself a compaction, which is then refused.
    //
    // The mode in use is that of the chosen record of the active sector,
    // SECDED without one. Every boot write carries it, so it is also the mode
    // after any rewrite, and REC_MODE.STORE starts with it.
    function void boot_load(input int bank);
      sector_log_t logs[2];
      bit          same_seq;
      int          newer;
      int          winner;
      int          other;
      for (int index = 0; index < 2; index++) begin
        logs[index] = sector_log(bank, int'(PSECT_INFO_BASE) + index);
      end
      newer = 0;
      if (logs[0].chosen < 0 && logs[1].chosen >= 0) newer = 1;
      if (logs[0].chosen >= 0 && logs[1].chosen >= 0
          && sequence_newer(logs[1].seq_number, logs[0].seq_number))
        newer = 1;
      same_seq = logs[0].chosen >= 0 && logs[1].chosen >= 0
          && logs[1].seq_number == logs[0].seq_number;
      if (same_seq && sequence_newer(logs[1].first_seq, logs[0].first_seq)) newer = 1;

      // passed-over sector
      winner = newer;
      passed_over[bank] = -1;
      if (never_committed(logs[newer]) && logs[1-newer].chosen >= 0) begin
        winner            = 1 - newer;
        passed_over[bank] = int'(PSECT_INFO_BASE) + newer;
      end
      other = 1 - winner;

      active_sector[bank]     = int'(PSECT_INFO_BASE) + winner;
      boot_slot[bank]         = logs[winner].chosen;
      boot_seq[bank]          = logs[winner].seq_number;
      mode_use[bank]          = logs[winner].chosen_mode;
      mode_store[bank]        = logs[winner].chosen_mode;
      bch_mode[bank]          = logs[winner].chosen_mode == MODE_BCH;
      highest_nonblank[bank]  = logs[winner].highest;
      other_accepted[bank]    = logs[other].chosen >= 0;
      other_slot0_blank[bank] = logs[other].slot0_blank;
      other_trim_blank[bank]  = logs[other].trim_blank;

      // erase conditions 1 to 4
      erase_allowed[bank] = log_keeps_record(logs[winner]) || !other_accepted[bank]
          || passed_over[bank] >= 0;
      log_rewrite[bank]   = logs[winner].rewrite;
      log_compact[bank]   = log_rewrite[bank] && logs[winner].highest == LOG_SLOTS - 1;
      log_refused[bank]   = log_compact[bank] && !erase_allowed[bank];
      apply_trim_sector(bank, trim_sector[bank]);
      spare_table[bank] = logs[winner].table_value;
      for (int sector = 0; sector < MAIN_SECTORS; sector++) phys_of[bank][sector] = sector;
      for (int spare = 0; spare < SPARES; spare++) begin
        if (state_in_use(spare_table[bank][spare][9:8])) begin
          phys_of[bank][spare_table[bank][spare][7:0]] = int'(PSECT_SPARE_BASE) + spare;
        end
      end
    endfunction

    // Boot writes for a given trim choice, from the last log read. The clear
    // erases the other sector when it was passed over, or when it holds no
    // accepted record and its slot 0 or an untaken trim area is written.
    function void apply_trim_sector(input int bank, input int psect);
      int other;
      other = active_sector[bank] == int'(PSECT_INFO_BASE) ? int'(PSECT_INFO_BASE) + 1
                                                             : int'(PSECT_INFO_BASE);
      trim_sector[bank] = psect;
      boot_settle[bank] = psect == other && (erase_allowed[bank] || !log_refused[bank]);
      boot_rewrite[bank] = log_rewrite[bank] || boot_settle[bank];
      boot_compact[bank] = log_compact[bank] || boot_settle[bank];
      boot_compact_refused[bank] = log_refused[bank] && !boot_settle[bank];
      boot_rewrite_seq[bank] = (boot_seq[bank] + (boot_compact[bank] ? 2 : 1)) & 12'hFFF;
      boot_clear[bank] = -1;
      if (!boot_settle[bank] && (passed_over[bank] >= 0 || (!other_accepted[bank]
          && (!other_slot0_blank[bank] || (!other_trim_blank[bank] && psect != other))))) begin
        boot_clear[bank] = other;
      end
    endfunction

    // Whether a record write or store that compacts now may erase the
    // other sector. A record committed since the boot is whole, so a
    // boot_load after the commit finds condition 1.
    function bit compaction_allowed(input int bank);
      return erase_allowed[bank];
    endfunction

    // Called at every reset release: buffers and log clear, records reload.
    function void on_reset();
      clear_buffers();
      clear_log();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        trimmed[bank] = 1'b0;
        refresh_last_spare[bank] = SPARES - 1;
        boot_load(bank);
      end
    endfunction

    function int phys_sector(input int bank, input int sector);
      return phys_of[bank][sector];
    endfunction

    // Slot that the next record write of a bank must use, -1 when the log is
    // full. Records go only above the highest non-blank slot.
    function int next_record_slot(input int bank);
      int highest;
      highest = -1;
      for (int slot = 0; slot < LOG_SLOTS; slot++) begin
        if (!read_slot(bank, slot, active_sector[bank]).blank) highest = slot;
      end
      return highest + 1 < LOG_SLOTS ? highest + 1 : -1;
    endfunction

    // =========================================================================
    // Program and erase outcomes
    // =========================================================================
    // Blank check of a program command: every cell that must stay 1 reads 1
    // at the erase-verify code. A failing line ends with no pulse.
    function bit program_blank_ok(input int bank, input int psect, input int line,
                                  input logic [DATA_W-1:0] data);
      logic [CODE_W-1:0] target;
      logic [CODE_W-1:0] cells;
      target = encode(data);
      cells  = read_cells(bank, psect, line, blank_code(bank));
      return (target & ~cells) == '0;
    endfunction

    // Cells a program command still has to move: target 0 and reading 1 at
    // the program-verify code. An empty mask means the line needs no pulse.
    function logic [CODE_W-1:0] program_mask(input int bank, input int psect, input int line,
                                             input logic [DATA_W-1:0] data);
      logic [CODE_W-1:0] target;
      target = encode(data);
      return ~target & read_cells(bank, psect, line, pv_code(bank));
    endfunction

    // A program passed verify when no target-0 cell reads 1 at the
    // program-verify code; an erase when every cell of the sector reads 1 at
    // the erase-verify code.
    function bit program_verified(input int bank, input int psect, input int line,
                                  input logic [DATA_W-1:0] data);
      return program_mask(bank, psect, line, data) == '0;
    endfunction

    function bit erase_verified(input int bank, input int psect);
      for (int line = 0; line < LINES; line++) begin
        if (read_cells(bank, psect, line, ev_code(bank)) != {CODE_W{1'b1}}) return 1'b0;
      end
      return 1'b1;
    endfunction

    // =========================================================================
    // Line buffers and host log
    // =========================================================================
    function void clear_buffers();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        buf_valid[bank][0] = 1'b0;
        buf_valid[bank][1] = 1'b0;
        buf_tag[bank][0]   = -1;
        buf_tag[bank][1]   = -1;
        buf_lru[bank]      = 0;
      end
    endfunction

    function void buffer_invalidate(input int bank);
      buf_valid[bank][0] = 1'b0;
      buf_valid[bank][1] = 1'b0;
    endfunction

    function void clear_log();
      corr_count      = 0;
      corr_addr       = '0;
      uncorr_count    = 0;
      uncorr_addr     = '0;
      uncorr_syndrome = '0;
      corr_bits       = 0;
      uncorr_s3       = '0;
    endfunction

    function int line_tag(input logic [31:0] addr);
      return int'(addr[21:4]);
    endfunction

    // Data the host should see at an address, with no effect on any state.
    function decode_t host_line(input logic [31:0] addr);
      int bank;
      int psect;
      bank  = int'(addr[21]);
      psect = phys_of[bank][addr[20:13]];
      if (bch_mode[bank]) begin
        return pair_line(bank, psect, int'(addr[12:4]), nominal_code(bank), nominal_code(bank));
      end
      return decode(read_cells(bank, psect, int'(addr[12:4]), nominal_code(bank)));
    endfunction

    // =========================================================================
    // BCH pairs
    // =========================================================================
    // The pair holding a line, each of its lines read at its own code and
    // decoded by the reference of the pair code
    function cbr_ref_bch_pkg::ref_bch_result_t pair_decode(input int bank, input int psect,
                                                           input int line, input int code_even,
                                                           input int code_odd);
      cbr_ref_bch_pkg::ref_pair_t pair;
      int first;
      first   = line & ~1;
      pair[0] = read_cells(bank, psect, first, code_even);
      pair[1] = read_cells(bank, psect, first + 1, code_odd);
      return cbr_ref_bch_pkg::ref_bch_decode(pair);
    endfunction

    // Requested line of a pair decode, in the form of a line decode: single
    // stands for 1 or 2 bits corrected, syndrome for S1
    function decode_t pair_line(input int bank, input int psect, input int line,
                                input int code_even, input int code_odd);
      cbr_ref_bch_pkg::ref_bch_result_t pair_result;
      decode_t result;
      pair_result         = pair_decode(bank, psect, line, code_even, code_odd);
      result.corrected    = pair_result.code[line&1];
      result.data         = result.corrected[DATA_W-1:0];
      result.bits         = int'(pair_result.corrected);
      result.single       = !pair_result.uncorrectable && pair_result.corrected != 0;
      result.double_error = pair_result.uncorrectable;
      result.syndrome     = pair_result.s1;
      result.s3           = pair_result.s3;
      return result;
    endfunction

    // Data-phase length of a miss with the bank idle
    function int miss_latency(input int bank);
      int wait_cycles;
      wait_cycles = (rd_wait == 0) ? 1 : rd_wait;
      return bch_mode[bank] ? 2 * wait_cycles + 4 : wait_cycles + 3;
    endfunction

    // ECC_CORR_ADDR and ECC_UNCORR_SYND with every field
    function logic [31:0] corr_addr_word();
      return {6'd0, 2'(corr_bits), 2'd0, corr_addr};
    endfunction

    function logic [31:0] uncorr_synd_word();
      return {14'd0, uncorr_s3, uncorr_syndrome};
    endfunction

    function logic [31:0] host_word(input logic [31:0] addr);
      decode_t line;
      line = host_line(addr);
      return line.data[32*addr[3:2]+:32];
    endfunction

    // One host read as the design must serve it with the bank idle at the
    // nominal code: buffer hit or miss, data, response, log and latency.
    function host_result_t host_read(input logic [31:0] addr);
      host_result_t result;
      decode_t      line;
      int           bank;
      int           tag;
      int           entry;
      bank         = int'(addr[21]);
      tag          = line_tag(addr);
      result.psect = phys_of[bank][addr[20:13]];
      result.hit   = 1'b0;
      entry        = -1;
      for (int index = 0; index < 2; index++) begin
        if (buf_valid[bank][index] && buf_tag[bank][index] == tag) entry = index;
      end
      line                = host_line(addr);
      result.data         = line.data[32*addr[3:2]+:32];
      result.single       = line.single;
      result.double_error = line.double_error;
      result.syndrome     = line.syndrome;
      result.bits         = line.bits;
      result.s3           = line.s3;
      if (entry >= 0) begin
        result.data         = buf_data[bank][entry][32*addr[3:2]+:32];
        result.hit          = 1'b1;
        result.resp         = 1'b0;
        result.single       = 1'b0;
        result.double_error = 1'b0;
        result.bits         = 0;
        result.s3           = '0;
        result.latency      = 1;
        buf_lru[bank]       = 1 - entry;
        return result;
      end
      result.latency = miss_latency(bank);
      if (line.double_error) begin
        result.resp = 1'b1;
        uncorr_count++;
        uncorr_addr     = {addr[21:2], 2'b00};
        uncorr_syndrome = line.syndrome;
        uncorr_s3       = line.s3;
        return result;
      end
      result.resp = 1'b0;
      if (line.single) begin
        corr_count++;
        corr_addr = {addr[21:2], 2'b00};
        corr_bits = line.bits;
      end
      if (!buf_valid[bank][0]) entry = 0;
      else if (!buf_valid[bank][1]) entry = 1;
      else entry = buf_lru[bank];
      buf_valid[bank][entry] = 1'b1;
      buf_tag[bank][entry]   = tag;
      buf_data[bank][entry]  = line.data;
      buf_lru[bank]          = 1 - entry;
      return result;
    endfunction


    // =========================================================================
    // Repair outcome
    // =========================================================================
    // Spare table and status that one repair of a logical sector must leave,
    // from the table of the last boot_load. failing marks the spares whose
    // erase or copy will exhaust, and source_double a source line that decodes
    // as a double error. spare is the spare mapped, -1 when none.
    function repair_status_e repair_predict(
        input int bank, input int lsect, input repair_mode_e mode, input bit [SPARES-1:0] failing,
        input bit source_double, output logic [9:0] entries[SPARES], output int spare,
        output bit record_written);
      int chosen;
      entries        = spare_table[bank];
      spare          = -1;
      record_written = 1'b0;
      forever begin
        chosen = -1;
        for (int index = SPARES - 1; index >= 0; index--) begin
          if (entries[index][9:8] == 2'd0) chosen = index;
        end
        if (chosen < 0) begin
          record_written = entries != spare_table[bank];
          return REPAIR_NO_SPARE;
        end
        if (failing[chosen]) begin
          entries[chosen][9:8] = 2'd2;
          continue;
        end
        if (mode != REPAIR_NO_COPY && source_double) begin
          entries = spare_table[bank];
          return REPAIR_UNCORRECTABLE;
        end
        for (int index = 0; index < SPARES; index++) begin
          if (state_in_use(entries[index][9:8]) && int'(entries[index][7:0]) == lsect) begin
            entries[index][9:8] = SPARE_RETIRED;
          end
        end
        entries[chosen] = {2'd1, 8'(lsect)};
        spare           = chosen;
        record_written  = 1'b1;
        return REPAIR_OK;
      end
    endfunction

    // =========================================================================
    // Refresh outcome
    // =========================================================================
    function bit state_in_use(input logic [1:0] state);
      return state == SPARE_MAPPED || state == SPARE_HOME;
    endfunction

    // Spare that maps a logical sector, -1 when it is on its main sector
    function int spare_holding(input logic [9:0] entries[SPARES], input int lsect);
      for (int spare = 0; spare < SPARES; spare++) begin
        if (state_in_use(entries[spare][9:8]) && int'(entries[spare][7:0]) == lsect) return spare;
      end
      return -1;
    endfunction

    function refresh_faults_t no_faults();
      refresh_faults_t faults;
      faults.failing_spares   = '0;
      faults.main_fails       = 1'b0;
      faults.source_double    = -1;
      faults.back_double      = -1;
      faults.record_fail      = -1;
      faults.candidate_sector = -1;
      faults.hv_timeout       = TIMEOUT_NONE;
      return faults;
    endfunction

    // First free spare after the last one a refresh took, wrapping from 7
    // to 0. A failing spare is retired and the search goes on after it.
    function int take_refresh_spare(inout logic [9:0] entries[SPARES], inout int last,
                                    input bit [SPARES-1:0] failing, inout int retired);
      int spare;
      forever begin
        spare = -1;
        for (int step = 1; step <= SPARES && spare < 0; step++) begin
          if (entries[(last+step)%SPARES][9:8] == SPARE_FREE) spare = (last + step) % SPARES;
        end
        if (spare < 0) return -1;
        last = spare;
        if (!failing[spare]) return spare;
        entries[spare][9:8] = SPARE_RETIRED;
        retired++;
      end
    endfunction

    // An erase HV time-out ends the refresh with FAILED_READ and no further
    // record. The spare it was erasing stays free, and the turn has moved
    // to it. Returns 1 when the erase of this kind times out.
    function bit refresh_timed_out(inout refresh_predict_t result, input refresh_faults_t faults,
                                   input refresh_timeout_e erase);
      if (faults.hv_timeout != erase) return 1'b0;
      result.status    = REFRESH_FAILED_READ;
      result.spare     = -1;
      result.fail_line = -1;
      return 1'b1;
    endfunction

    // Appends a record, or ends the prediction with RECORD_ERROR when the
    // faults make this record fail. Returns 0 when the refresh ends here.
    function bit refresh_record(inout refresh_predict_t result, input logic [9:0] entries[SPARES],
                                input refresh_faults_t faults);
      if (faults.record_fail == result.records) begin
        result.status = REFRESH_RECORD_ERROR;
        return 1'b0;
      end
      result.record_table[result.records] = entries;
      result.final_table = entries;
      result.records++;
      return 1'b1;
    endfunction

    // One refresh of a bank from the table of the last boot_load and the
    // refresh turn. id is a logical sector for a manual start, and a queued
    // physical sector when queued is set.
    function refresh_predict_t refresh_predict(input int bank, input int id, input bit queued,
                                               input refresh_faults_t faults);
      refresh_predict_t result;
      logic       [9:0] entries[SPARES];
      int               holder;
      int               spare;

      entries               = spare_table[bank];
      result.status         = REFRESH_OK;
      result.lsect          = id;
      result.source         = id;
      result.spare          = -1;
      result.retired        = 0;
      result.fail_line      = -1;
      result.records        = 0;
      result.final_table    = entries;
      result.last_spare     = refresh_last_spare[bank];
      result.candidate      = 1'b0;
      result.cleared_sector = -1;

      // resolve L and the drop rules
      if (queued && id >= int'(PSECT_SPARE_BASE)) begin
        holder = id - int'(PSECT_SPARE_BASE);
        if (!state_in_use(entries[holder][9:8])) begin
          result.lsect  = -1;
          result.status = REFRESH_DROPPED;
          return result;
        end
        result.lsect = int'(entries[holder][7:0]);
      end else begin
        holder = spare_holding(entries, id);
        if (queued && holder >= 0) begin
          result.lsect  = -1;
          result.status = REFRESH_DROPPED;
          return result;
        end
      end
      result.source = holder < 0 ? result.lsect : int'(PSECT_SPARE_BASE) + holder;
      if (faults.candidate_sector == result.lsect) begin
        result.status = REFRESH_DROPPED;
        return result;
      end
      result.cleared_sector = result.source;

      // L on its main sector: out to spare k and home again
      if (holder < 0) begin
        spare = take_refresh_spare(entries, result.last_spare, faults.failing_spares,
                                   result.retired);
        if (spare < 0) begin
          result.status = REFRESH_NO_SPARE;
          if (result.retired > 0) void'(refresh_record(result, entries, faults));
          return result;
        end
        if (refresh_timed_out(result, faults, TIMEOUT_SPARE_ERASE)) return result;
        if (faults.source_double >= 0) begin
          result.status    = REFRESH_UNCORRECTABLE;
          result.fail_line = faults.source_double;
          result.candidate = 1'b1;
          return result;
        end
        entries[spare] = {SPARE_HOME, 8'(result.lsect)};
        if (!refresh_record(result, entries, faults)) return result;
        if (refresh_timed_out(result, faults, TIMEOUT_MAIN_ERASE)) return result;
        if (faults.back_double >= 0) begin
          result.status    = REFRESH_UNCORRECTABLE;
          result.fail_line = faults.back_double;
          result.candidate = 1'b1;
          return result;
        end
        if (faults.main_fails) begin
          entries[spare][9:8] = SPARE_MAPPED;
          if (refresh_record(result, entries, faults)) result.status = REFRESH_KEPT_ON_SPARE;
          return result;
        end
        entries[spare][9:8] = SPARE_FREE;
        if (refresh_record(result, entries, faults)) result.spare = spare;
        return result;
      end

      // L on spare j in state 3: home without a spare
      if (entries[holder][9:8] == SPARE_HOME) begin
        if (refresh_timed_out(result, faults, TIMEOUT_MAIN_ERASE)) return result;
        if (faults.source_double >= 0) begin
          result.status    = REFRESH_UNCORRECTABLE;
          result.fail_line = faults.source_double;
          result.candidate = 1'b1;
          return result;
        end
        if (faults.main_fails) begin
          entries[holder][9:8] = SPARE_MAPPED;
          if (refresh_record(result, entries, faults)) result.status = REFRESH_KEPT_ON_SPARE;
          return result;
        end
        entries[holder][9:8] = SPARE_FREE;
        if (refresh_record(result, entries, faults)) result.spare = holder;
        return result;
      end

      // L on spare j in state 1: over to the next spare in turn
      spare = take_refresh_spare(entries, result.last_spare, faults.failing_spares,
                                 result.retired);
      if (spare < 0) begin
        result.status = REFRESH_NO_SPARE;
        if (result.retired > 0) void'(refresh_record(result, entries, faults));
        return result;
      end
      if (refresh_timed_out(result, faults, TIMEOUT_SPARE_ERASE)) return result;
      if (faults.source_double >= 0) begin
        result.status    = REFRESH_UNCORRECTABLE;
        result.fail_line = faults.source_double;
        result.candidate = 1'b1;
        return result;
      end
      entries[spare]       = {SPARE_MAPPED, 8'(result.lsect)};
      entries[holder][9:8] = SPARE_FREE;
      if (refresh_record(result, entries, faults)) result.spare = spare;
      return result;
    endfunction

    // The refresh turn moves on once the refresh has ended. The table
    // itself is reloaded from the cells by boot_load.
    function void refresh_commit(input int bank, input refresh_predict_t result);
      if (result.status != REFRESH_DROPPED) refresh_last_spare[bank] = result.last_spare;
    endfunction

  endclass

endpackage
