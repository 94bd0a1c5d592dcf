// =============================================================================
// cbr_ref_trim.sv : reference model of the temperature trim
// =============================================================================

package cbr_ref_trim_pkg;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map of the trim
  // ---------------------------------------------------------------------------
  // The generated register package does not carry these yet. Tests use only
  // the names below, so the switch to the generated names is made here.
  localparam logic [11:0] TRIM_CTRL_OFFSET   = 12'hA00;
  localparam logic [11:0] TRIM_HYST_OFFSET   = 12'hA04;
  localparam logic [11:0] TRIM_DWELL_OFFSET  = 12'hA08;
  localparam logic [11:0] TRIM_STALE_OFFSET  = 12'hA0C;
  localparam logic [11:0] TRIM_STATUS_OFFSET = 12'hA10;
  localparam logic [11:0] TRIM_FLAGS_OFFSET  = 12'hA14;
  localparam logic [11:0] TRIM_SAMPLE_OFFSET = 12'hA18;
  localparam logic [11:0] TRIM_EFF_OFFSET    = 12'hA20;
  localparam logic [11:0] TRIM_EFF_STRIDE    = 12'h004;
  localparam logic [11:0] TRIM_TABLE_OFFSET  = 12'hA40;
  localparam logic [11:0] TRIM_TABLE_STRIDE  = 12'h020;

  localparam int          TRIM_STATUS_STALE_LSB = 16;
  localparam int          TRIM_STATUS_SEEN_LSB  = 17;
  localparam int          IRQ_TRIM_STALE_LSB    = 12;
  localparam int          IRQ_TRIM_CLAMP_LSB    = 13;
  localparam logic [31:0] REC_CTRL_STORE_MASK   = 32'h0000_0002;
  localparam int          REC_STATE_ACTIVE_LSB  = 28;

  // ---------------------------------------------------------------------------
  // Values
  // ---------------------------------------------------------------------------
  localparam int BAND_COUNT    = 8;
  localparam int INFO_SECTOR_0 = 264;
  localparam int INFO_SECTOR_1 = 265;
  localparam int AREA_LINE     = 192;
  localparam int RESET_NOMINAL = 128;
  localparam int RESET_PV      = 16;
  localparam int RESET_EV      = 16;
  localparam int RESET_BLANK   = RESET_NOMINAL - RESET_EV / 2;
  localparam int RESET_HYST    = 2;
  localparam int RESET_DWELL   = 1024;
  localparam int RESET_STALE   = 65536;

  // Cycles the design may take from temp_valid to the band and code change
  localparam int LATENCY = 8;

  typedef struct {
    int bound;
    int read;
    int pv;
    int ev;
  } entry_t;

  typedef entry_t table_t[BAND_COUNT];

  typedef struct {
    int nominal;
    int pv;
    int ev;
    int blank;
    bit clamped;
  } codes_t;

  typedef struct {
    bit             accepted;
    bit             third_blank;
    bit             third_marginal;
    int             seq_number;
    table_t         table_value;
    logic   [255:0] word;
  } area_t;

  // ===========================================================================
  // Model
  // ===========================================================================
  class cbr_ref_trim;

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    bit          enable;
    int          hyst;
    int          dwell;
    int          stale_limit;
    int          nominal_ref;
    int          pv_offset;
    int          ev_offset;

    // -------------------------------------------------------------------------
    // Per bank
    // -------------------------------------------------------------------------
    table_t      tables          [NUM_BANKS];
    bit          in_use          [NUM_BANKS];
    bit          test_table      [NUM_BANKS];
    bit          boot_table      [NUM_BANKS];
    int          boot_sequence   [NUM_BANKS];
    int          boot_sector     [NUM_BANKS];
    int          band            [NUM_BANKS];
    bit          band_set        [NUM_BANKS];
    bit          direct_pending  [NUM_BANKS];
    longint      last_change     [NUM_BANKS];
    int          changes         [NUM_BANKS];
    bit          clamp           [NUM_BANKS];
    bit          boot_waiting    [NUM_BANKS];

    // The other outcome of a boot whose third-copy blank check lies within
    // read noise, which the design may take instead
    bit          alt_valid       [NUM_BANKS];
    int          alt_sector      [NUM_BANKS];
    int          alt_sequence    [NUM_BANKS];
    table_t      alt_tables      [NUM_BANKS];

    // -------------------------------------------------------------------------
    // Sensor
    // -------------------------------------------------------------------------
    bit          stale;
    bit          seen;
    longint      last_sample;
    int          last_code;
    bit          irq_stale;
    bit          irq_clamp;

    // Set when an event fell within LATENCY cycles of a dwell or stale limit,
    // where the outcome depends on the design's exact latency.
    bit          ambiguous;

    // Codes either side of the blank-check code within which a third-copy
    // cell may read either way, 0 for noise-free reads
    real         noise_margin = 0.0;

    function new();
      power_on(0);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        in_use[bank]     = 1'b0;
        boot_table[bank] = 1'b0;
        for (int index = 0; index < BAND_COUNT; index++) tables[bank][index] = '{0, 0, 0, 0};
      end
      if (crc32_bytes(224'h0) != 32'h8070_77E9 || crc32_bytes({224{1'b1}}) != 32'h80E3_231D
          || crc32_bytes(224'h00_0102_0304_0506_0708_090A_0B0C_0D0E_0F10_1112_1314_1516_1718_191A_1B)
          != 32'hD708_085D) begin
        $error("trim model CRC-32 disagrees with zlib");
      end
    endfunction

    // =========================================================================
    // Reset and boot
    // =========================================================================
    // Register reset values and the sensor state. The tables found at boot
    // are given by boot_tables.
    function void power_on(input longint now);
      enable      = 1'b1;
      hyst        = RESET_HYST;
      dwell       = RESET_DWELL;
      stale_limit = RESET_STALE;
      nominal_ref = RESET_NOMINAL;
      pv_offset   = RESET_PV;
      ev_offset   = RESET_EV;
      stale       = 1'b0;
      seen        = 1'b0;
      last_sample = now;
      last_code   = 0;
      irq_stale   = 1'b0;
      irq_clamp   = 1'b0;
      ambiguous   = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        test_table[bank]     = 1'b0;
        band[bank]           = 0;
        band_set[bank]       = 1'b0;
        direct_pending[bank] = 1'b1;
        last_change[bank]    = now;
        changes[bank]        = 0;
        clamp[bank]          = 1'b0;
        boot_waiting[bank]   = 1'b0;
      end
    endfunction

    // Newer accepted area of two, -1 for none
    function int area_winner(input area_t areas[2]);
      int winner;
      winner = -1;
      if (areas[0].accepted) winner = 0;
      if (areas[1].accepted && (winner < 0 || sequence_newer(areas[1].seq_number,
                                                             areas[0].seq_number))) begin
        winner = 1;
      end
      return winner;
    endfunction

    // Reads both trim areas of every bank through the reference model at the
    // untrimmed nominal code and takes the newer accepted table. At most one
    // area with a marginal third copy gives the other outcome.
    function void boot_tables(input cbr_ref_pkg::cbr_ref_model cells);
      area_t areas    [2];
      area_t flipped  [2];
      int    winner;
      int    other;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        areas[0] = read_area(cells, bank, INFO_SECTOR_0);
        areas[1] = read_area(cells, bank, INFO_SECTOR_1);
        winner   = area_winner(areas);
        alt_valid[bank] = 1'b0;
        for (int sector = 0; sector < 2; sector++) begin
          flipped = areas;
          if (areas[sector].third_marginal && word_accepted(areas[sector].word)) begin
            flipped[sector].accepted = !areas[sector].accepted;
            other = area_winner(flipped);
            if (other != winner && other >= 0) begin
              alt_valid[bank]    = 1'b1;
              alt_sector[bank]   = INFO_SECTOR_0 + other;
              alt_sequence[bank] = flipped[other].seq_number;
              alt_tables[bank]   = flipped[other].table_value;
            end
          end
        end
        boot_table[bank]    = winner >= 0;
        in_use[bank]        = winner >= 0;
        boot_sequence[bank] = winner >= 0 ? areas[winner].seq_number : -1;
        boot_sector[bank]   = winner >= 0 ? INFO_SECTOR_0 + winner : -1;
        boot_waiting[bank]  = winner >= 0;
        for (int index = 0; index < BAND_COUNT; index++) begin
          tables[bank][index] = winner >= 0 ? areas[winner].table_value[index] : '{0, 0, 0, 0};
        end
      end
    endfunction

    function bit sequence_newer(input int a, input int b);
      int ahead;
      ahead = (a - b) & 12'hFFF;
      return ahead >= 1 && ahead <= 2047;
    endfunction

    // =========================================================================
    // Trim area word
    // =========================================================================
    // zlib CRC-32 over the 28 bytes of W[255:32], most significant first
    function logic [31:0] crc32_bytes(input logic [223:0] body);
      logic [31:0] crc;
      crc = 32'hFFFF_FFFF;
      for (int byte_index = 0; byte_index < 28; byte_index++) begin
        crc ^= {24'd0, body[223-8*byte_index-:8]};
        for (int step = 0; step < 8; step++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
      return ~crc;
    endfunction

    function logic [255:0] make_word(input int seq_number, input table_t table_value);
      logic [255:0] word;
      word          = '0;
      word[255:252] = 4'h5;
      word[251:240] = 12'(seq_number);
      for (int index = 0; index < BAND_COUNT; index++) begin
        word[48+24*index+:24] = {
          8'(table_value[index].bound),
          5'(table_value[index].read),
          5'(table_value[index].pv),
          5'(table_value[index].ev),
          1'b0
        };
      end
      word[31:0] = crc32_bytes(word[255:32]);
      return word;
    endfunction

    function table_t word_table(input logic [255:0] word);
      table_t           table_value;
      logic   [23:0]    field;
      for (int index = 0; index < BAND_COUNT; index++) begin
        field                    = word[48+24*index+:24];
        table_value[index].bound = int'(field[23:16]);
        table_value[index].read  = int'($signed(field[15:11]));
        table_value[index].pv    = int'($signed(field[10:6]));
        table_value[index].ev    = int'($signed(field[5:1]));
      end
      return table_value;
    endfunction

    function bit word_accepted(input logic [255:0] word);
      if ($isunknown(word)) return 1'b0;
      if (word[255:252] != 4'h5) return 1'b0;
      if (word[31:0] != crc32_bytes(word[255:32])) return 1'b0;
      return table_ok(word_table(word));
    endfunction

    // Rising bounds 0 to 6, and no clamp in any band at the reset codes
    function bit table_ok(input table_t table_value);
      codes_t codes;
      for (int index = 0; index < 6; index++) begin
        if (table_value[index].bound >= table_value[index+1].bound) return 1'b0;
      end
      for (int index = 0; index < BAND_COUNT; index++) begin
        codes = trimmed_codes(RESET_NOMINAL, RESET_PV, RESET_EV, table_value[index]);
        if (codes.clamped) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Table of the other outcome, taken when the design showed it
    function void take_alternative(input int bank);
      tables[bank]        = alt_tables[bank];
      boot_sequence[bank] = alt_sequence[bank];
      boot_sector[bank]   = alt_sector[bank];
      boot_table[bank]    = 1'b1;
      in_use[bank]        = 1'b1;
      alt_valid[bank]     = 1'b0;
      if (band_set[bank]) band[bank] = direct_band(bank, last_code);
      update_clamps();
    endfunction

    // First and second line of copy c are lines 192 + 2c and 193 + 2c.
    function area_t read_area(input cbr_ref_pkg::cbr_ref_model cells, input int bank,
                              input int psect);
      area_t                                  area;
      logic                   [255:0]         words[3];
      cbr_ref_pkg::decode_t                   first;
      cbr_ref_pkg::decode_t                   second;
      real                                    highest;
      for (int copy = 0; copy < 3; copy++) begin
        first  = cells.decode(cells.read_cells(bank, psect, AREA_LINE + 2 * copy, RESET_NOMINAL));
        second = cells.decode(cells.read_cells(bank, psect, AREA_LINE + 2 * copy + 1,
                                               RESET_NOMINAL));
        words[copy] = {first.data, second.data};
      end
      area.word        = (words[0] & words[1]) | (words[0] & words[2]) | (words[1] & words[2]);
      area.third_blank = 1'b1;
      highest          = -1.0e9;
      for (int line = AREA_LINE + 4; line < AREA_LINE + 6; line++) begin
        if (cells.read_cells(bank, psect, line, RESET_BLANK) != {CODE_W{1'b1}}) begin
          area.third_blank = 1'b0;
        end
        for (int index = 0; index < CODE_W; index++) begin
          if (cells.read_threshold(bank, psect, line, index) > highest) begin
            highest = cells.read_threshold(bank, psect, line, index);
          end
        end
      end
      area.third_marginal = noise_margin > 0.0 && highest > real'(RESET_BLANK) - noise_margin
                         && highest < real'(RESET_BLANK) + noise_margin;
      area.accepted    = word_accepted(area.word) && !area.third_blank;
      area.seq_number    = int'(area.word[251:240]);
      area.table_value = word_table(area.word);
      return area;
    endfunction

    // =========================================================================
    // Record writes
    // =========================================================================
    // Where the next record write of a bank goes, from the log as the cells
    // hold it now: the active sector, or slot 0 of the other sector when the
    // active one has no blank slot left, which is a compaction.
    function void next_write(input cbr_ref_pkg::cbr_ref_model cells, input int bank,
                             output int psect, output int slot, output int seq_number,
                             output bit compacts);
      cells.boot_load(bank);
      seq_number = (cells.boot_seq[bank] + 1) & 12'hFFF;
      slot       = cells.next_record_slot(bank);
      psect      = cells.active_sector[bank];
      compacts   = slot < 0;
      if (compacts) begin
        psect = psect == INFO_SECTOR_0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
        slot  = 0;
      end
    endfunction

    // =========================================================================
    // Codes
    // =========================================================================
    function int saturate(input int value);
      return value < 0 ? 0 : (value > 255 ? 255 : value);
    endfunction

    function codes_t trimmed_codes(input int nominal_value, input int pv_value, input int ev_value,
                                   input entry_t entry);
      codes_t codes;
      int     raw;
      codes.clamped = 1'b0;
      raw = nominal_value + entry.read;
      codes.nominal = raw < 2 ? 2 : (raw > 254 ? 254 : raw);
      if (codes.nominal != raw) codes.clamped = 1'b1;
      raw = saturate(nominal_value + pv_value + entry.pv);
      codes.pv = raw < codes.nominal + 1 ? codes.nominal + 1 : raw;
      if (codes.pv != raw) codes.clamped = 1'b1;
      raw = saturate(nominal_value - ev_value + entry.ev);
      codes.ev = raw > codes.nominal - 2 ? codes.nominal - 2 : raw;
      if (codes.ev != raw) codes.clamped = 1'b1;
      codes.blank = codes.nominal - (codes.nominal - codes.ev) / 2;
      return codes;
    endfunction

    function codes_t untrimmed_codes();
      codes_t codes;
      codes.clamped = 1'b0;
      codes.nominal = nominal_ref;
      codes.pv      = nominal_ref + pv_offset > 255 ? 255 : nominal_ref + pv_offset;
      codes.ev      = nominal_ref < ev_offset ? 0 : nominal_ref - ev_offset;
      codes.blank   = nominal_ref < ev_offset / 2 ? 0 : nominal_ref - ev_offset / 2;
      return codes;
    endfunction

    function bit applied(input int bank);
      return enable && in_use[bank] && band_set[bank];
    endfunction

    function codes_t effective(input int bank);
      if (!applied(bank)) return untrimmed_codes();
      return trimmed_codes(nominal_ref, pv_offset, ev_offset, tables[bank][band[bank]]);
    endfunction

    // A clamp in the codes of a load sets the sticky flag, and a rise raises
    // the interrupt.
    function void update_clamps();
      codes_t codes;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        codes = effective(bank);
        if (codes.clamped && !clamp[bank]) begin
          clamp[bank] = 1'b1;
          irq_clamp   = 1'b1;
        end
      end
    endfunction

    // =========================================================================
    // Bands
    // =========================================================================
    function int count_above(input int bank, input int code, input int shift);
      int count;
      int level;
      count = 0;
      for (int index = 0; index < BAND_COUNT - 1; index++) begin
        level = tables[bank][index].bound + shift;
        level = level < 0 ? 0 : (level > 255 ? 255 : level);
        if (code > level) count++;
      end
      return count;
    endfunction

    function int direct_band(input int bank, input int code);
      return count_above(bank, code, 0);
    endfunction

    // Band the hysteresis rule gives for a sample, dwell aside
    function int hysteresis_band(input int bank, input int code);
      int up;
      int down;
      up   = count_above(bank, code, hyst);
      down = count_above(bank, code, -hyst);
      if (up > band[bank]) return up;
      if (down < band[bank]) return down;
      return band[bank];
    endfunction

    // Held band changes and the stale flag at a given cycle. A change that
    // the dwell held back is made when the dwell ends, in the cycle given as
    // its sample cycle, unless the sensor went stale first. A sample in that
    // same cycle is taken by the sample path instead. Returns a mask of the
    // banks whose band changed.
    function bit [NUM_BANKS-1:0] advance(input longint now);
      bit     [NUM_BANKS-1:0] changed;
      int                     target;
      longint                 due;
      changed = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (seen && band_set[bank] && !direct_pending[bank]) begin
          target = hysteresis_band(bank, last_code);
          due    = last_change[bank] + longint'(dwell);
          if (target != band[bank] && due < now && due - last_sample < longint'(stale_limit)) begin
            if (due - last_sample >= longint'(stale_limit) - LATENCY) ambiguous = 1'b1;
            band[bank]        = target;
            last_change[bank] = due;
            changed[bank]     = 1'b1;
            changes[bank]++;
          end
        end
      end
      if (changed != '0) update_clamps();
      if (!stale && now - last_sample > longint'(stale_limit)) begin
        stale     = 1'b1;
        irq_stale = 1'b1;
        for (int bank = 0; bank < NUM_BANKS; bank++) boot_waiting[bank] = 1'b0;
      end
      return changed;
    endfunction

    // One sample at the cycle of its temp_valid. Returns a mask of the banks
    // whose band changed.
    function bit [NUM_BANKS-1:0] sample(input int code, input longint now);
      bit [NUM_BANKS-1:0] changed;
      int                 target;
      longint             elapsed;
      void'(advance(now));
      if (now - last_sample >= longint'(stale_limit) - LATENCY
          && now - last_sample <= longint'(stale_limit) + LATENCY) begin
        ambiguous = 1'b1;
      end
      changed     = '0;
      stale       = 1'b0;
      seen        = 1'b1;
      last_sample = now;
      last_code   = code;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (direct_pending[bank]) begin
          target               = direct_band(bank, code);
          changed[bank]        = target != band[bank] || !band_set[bank];
          band[bank]           = target;
          direct_pending[bank] = 1'b0;
          band_set[bank]       = 1'b1;
          last_change[bank]    = now;
          changes[bank]++;
        end else begin
          target  = hysteresis_band(bank, code);
          elapsed = now - last_change[bank];
          if (target != band[bank]) begin
            if (elapsed >= dwell - LATENCY && elapsed <= dwell + LATENCY) ambiguous = 1'b1;
            if (elapsed >= dwell) begin
              band[bank]        = target;
              last_change[bank] = now;
              changed[bank]     = 1'b1;
              changes[bank]++;
            end
          end
        end
      end
      update_clamps();
      return changed;
    endfunction

    // =========================================================================
    // Register writes
    // =========================================================================
    function void write_enable(input bit value);
      if (value && !enable) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          direct_pending[bank] = 1'b1;
          band_set[bank]       = 1'b0;
        end
      end
      enable = value;
      update_clamps();
    endfunction

    function void write_codes(input int nominal_value, input int pv_value, input int ev_value);
      nominal_ref = nominal_value;
      pv_offset   = pv_value;
      ev_offset   = ev_value;
      update_clamps();
    endfunction

    // The first test-mode write of a bank makes its registers the table in
    // use and starts the trims again from a direct set.
    function void write_entry(input int bank, input int index, input entry_t entry);
      tables[bank][index] = entry;
      if (!test_table[bank]) begin
        test_table[bank]     = 1'b1;
        in_use[bank]         = 1'b1;
        direct_pending[bank] = 1'b1;
        band_set[bank]       = 1'b0;
      end
      update_clamps();
    endfunction

    // A clamp that still acts keeps the flag through the clear and counts as
    // a new rise, because the codes are formed again in every cycle.
    function void clear_flags(input bit [NUM_BANKS-1:0] mask);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (mask[bank]) begin
          clamp[bank] = 1'b0;
          if (effective(bank).clamped) begin
            clamp[bank] = 1'b1;
            irq_clamp   = 1'b1;
          end
        end
      end
    endfunction

    // =========================================================================
    // Register views
    // =========================================================================
    function logic [31:0] status_word();
      logic [31:0] word;
      word = '0;
      word[2:0] = 3'(band[0]);
      word[6:4] = 3'(band[1]);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        word[8+bank]  = in_use[bank];
        word[10+bank] = test_table[bank];
        word[12+bank] = applied(bank);
      end
      word[TRIM_STATUS_STALE_LSB] = stale;
      word[TRIM_STATUS_SEEN_LSB]  = seen;
      return word;
    endfunction

    // Bits of TRIM_STATUS the model predicts. The band of a bank is left out
    // while its trims are not applied.
    function logic [31:0] status_mask();
      logic [31:0] mask;
      mask = 32'h0003_3F00;
      if (applied(0)) mask[2:0] = '1;
      if (applied(1)) mask[6:4] = '1;
      return mask;
    endfunction

    function logic [31:0] eff_word(input int bank);
      codes_t codes;
      codes = effective(bank);
      return {8'(codes.blank), 8'(codes.ev), 8'(codes.pv), 8'(codes.nominal)};
    endfunction

    function logic [31:0] table_word(input int bank, input int index);
      entry_t entry;
      entry = tables[bank][index];
      return {3'd0, 5'(entry.ev), 3'd0, 5'(entry.pv), 3'd0, 5'(entry.read), 8'(entry.bound)};
    endfunction

    function logic [31:0] alt_table_word(input int bank, input int index);
      entry_t entry;
      entry = alt_tables[bank][index];
      return {3'd0, 5'(entry.ev), 3'd0, 5'(entry.pv), 3'd0, 5'(entry.read), 8'(entry.bound)};
    endfunction

    function logic [31:0] flags_word();
      return {30'd0, clamp[1], clamp[0]};
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Table builders
  // ---------------------------------------------------------------------------
  // Bounds spaced evenly from first by step, one trim for every band
  function automatic table_t uniform_table(input int first, input int step, input int read,
                                           input int pv, input int ev);
    table_t table_value;
    for (int index = 0; index < BAND_COUNT; index++) begin
      table_value[index].bound = index < BAND_COUNT - 1 ? first + step * index : 0;
      table_value[index].read  = read;
      table_value[index].pv    = pv;
      table_value[index].ev    = ev;
    end
    return table_value;
  endfunction

endpackage
