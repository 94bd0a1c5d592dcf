// =============================================================================
// cbr_temp_trim_tb.sv : temperature trim unit testbench with its own model
// =============================================================================

module cbr_temp_trim_tb;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench settings
  // ---------------------------------------------------------------------------
  localparam realtime CLK_HALF = 1.1765ns;
  localparam int RANDOM_CYCLES = 400_000;
  localparam int BOUNDS = BANDS - 1;
  localparam int LAG = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  int errors = 0;
  int checks = 0;

  initial begin
    #(2.353ns * 5_000_000);
    $display("FAIL cbr_temp_trim_tb watchdog");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  cbr_trim_reg_if regs ();
  cbr_trim_if store_0 ();
  cbr_trim_if store_1 ();

  logic [TEMP_W-1:0] temp_code;
  logic              temp_valid;

  cbr_temp_trim u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .temp_code (temp_code),
      .temp_valid(temp_valid),
      .regs      (regs),
      .store_0   (store_0),
      .store_1   (store_1)
  );

  // ---------------------------------------------------------------------------
  // Register block stand-in
  // ---------------------------------------------------------------------------
  // The code registers are held here. A write shows its data, byte strobes
  // and register select as the register block shows them, and the next
  // values below are merged here from the same data.
  localparam int unsigned ENTRY_READ_LSB = 8;
  localparam int unsigned ENTRY_PV_LSB = 16;
  localparam int unsigned ENTRY_EV_LSB = 24;

  int                       reg_nominal;
  int                       reg_pv_offset;
  int                       reg_ev_offset;
  bit                       reg_enable;

  int                       write_nominal;
  int                       write_pv_offset;
  int                       write_ev_offset;
  int                       write_enable;
  bit                       write_table;
  int                       write_entry_bank;
  int                       write_entry_band;
  trim_entry_t              write_entry;

  int                       write_master;
  logic        [      31:0] write_data;
  logic        [       3:0] write_strb;
  logic        [      31:0] other_data;
  logic        [       3:0] other_strb;
  logic        [       1:0] write_select;
  logic        [BANK_W-1:0] other_bank;
  bit                       table_written;
  trim_entry_t              entry_written;
  trim_entry_t              other_entry;
  logic        [       4:0] other_store;
  logic        [       1:0] other_mask;
  logic        [BAND_W-1:0] other_band;
  int                       reg_nominal_next;
  int                       reg_pv_offset_next;
  int                       reg_ev_offset_next;
  bit                       reg_enable_next;
  logic        [      31:0] entry_old;
  logic        [      31:0] entry_merged;

  function automatic logic [31:0] entry_word(input trim_entry_t entry);
    logic [31:0] word;
    word                         = '0;
    word[TEMP_W-1:0]             = entry.bound;
    word[ENTRY_READ_LSB+:TRIM_W] = entry.read;
    word[ENTRY_PV_LSB+:TRIM_W]   = entry.pv;
    word[ENTRY_EV_LSB+:TRIM_W]   = entry.ev;
    return word;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // the other master shows data without a write
  assign write_select = 2'b01 << write_master;
  assign regs.wdata = write_master == 0 ? {other_data, write_data} : {write_data, other_data};
  assign regs.wstrb = write_master == 0 ? {other_strb, write_strb} : {write_strb, other_strb};

  assign regs.nominal_ref = ref_t'(reg_nominal);
  assign regs.pv_offset = ref_t'(reg_pv_offset);
  assign regs.ev_offset = ref_t'(reg_ev_offset);
  assign regs.enable = reg_enable;
  assign regs.nominal_write = write_nominal >= 0 ? write_select : '0;
  assign regs.pv_offset_write = write_pv_offset >= 0 ? write_select : '0;
  assign regs.ev_offset_write = write_ev_offset >= 0 ? write_select : '0;
  assign regs.enable_write = write_enable >= 0 ? write_select : '0;

  // The other master shows random stores without its select, and they must
  // change nothing.
  assign other_mask = ~write_select;
  assign regs.write_select = write_select;
  assign regs.nominal_store = (write_nominal >= 0 ? write_select : '0) |
      (other_store[0] ? other_mask : '0);
  assign regs.pv_offset_store = (write_pv_offset >= 0 ? write_select : '0) |
      (other_store[1] ? other_mask : '0);
  assign regs.ev_offset_store = (write_ev_offset >= 0 ? write_select : '0) |
      (other_store[2] ? other_mask : '0);
  assign regs.enable_store = (write_enable >= 0 ? write_select : '0) |
      (other_store[3] ? other_mask : '0);

  assign reg_nominal_next = (write_nominal >= 0 && write_strb[0]) ? int'(write_data[REF_W-1:0]) :
      reg_nominal;
  assign reg_pv_offset_next = (write_pv_offset >= 0 && write_strb[0]) ?
      int'(write_data[REF_W-1:0]) : reg_pv_offset;
  assign reg_ev_offset_next = (write_ev_offset >= 0 && write_strb[0]) ?
      int'(write_data[REF_W-1:0]) : reg_ev_offset;
  assign reg_enable_next = (write_enable >= 0 && write_strb[0]) ? write_data[0] : reg_enable;

  // table write merged with the entry in use, as the register block does
  assign entry_old = entry_word(regs.table_[write_entry_bank][write_entry_band]);
  assign entry_merged = merge(entry_old, write_data, write_strb);
  assign table_written = write_table && |write_strb;
  assign regs.table_write = table_written ? write_select : '0;
  assign regs.table_store = (table_written ? write_select : '0) |
      (other_store[4] ? other_mask : '0);

  // The other master's address shows another bank and band.
  assign regs.table_bank = write_master == 0 ? {other_bank, BANK_W'(write_entry_bank)} :
      {BANK_W'(write_entry_bank), other_bank};
  assign regs.table_band = write_master == 0 ? {other_band, BAND_W'(write_entry_band)} :
      {BAND_W'(write_entry_band), other_band};
  assign entry_written = '{
          bound: entry_merged[TEMP_W-1:0],
          read: entry_merged[ENTRY_READ_LSB+:TRIM_W],
          pv: entry_merged[ENTRY_PV_LSB+:TRIM_W],
          ev: entry_merged[ENTRY_EV_LSB+:TRIM_W]
      };
  assign regs.wr_entry = write_master == 0 ? {other_entry, entry_written} :
      {entry_written, other_entry};

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_nominal   <= int'(NOMINAL_REF_RESET);
      reg_pv_offset <= int'(PV_OFFSET_RESET);
      reg_ev_offset <= int'(EV_OFFSET_RESET);
      reg_enable    <= 1'b1;
    end else begin
      reg_nominal   <= reg_nominal_next;
      reg_pv_offset <= reg_pv_offset_next;
      reg_ev_offset <= reg_ev_offset_next;
      reg_enable    <= reg_enable_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Written from the rules of band selection and effective codes. A sample
  // in cycle t is registered at the end of t, its bound counts are formed in
  // t + 1, the band decision is made in t + 2 and applied at the end of t + 3,
  // so the band follows it from cycle t + 4 and the codes from t + 5. Every
  // decision uses the counts of the cycle before, with the STALE flag and the
  // seen flag of that cycle, and none is made while an earlier one waits to be
  // applied.
  typedef struct {
    int bound;
    int read;
    int pv;
    int ev;
  } entry_m;

  typedef struct {
    bit trimmed;
    int nominal;
    int pv;
    int ev;
    int blank;
    bit clamped;
  } codes_m;

  // shared
  int m_sample;
  bit m_seen;
  int m_age;
  bit m_stale;
  bit m_stale_event;
  bit m_enable;

  // per bank
  entry_m m_table[NUM_BANKS][BANDS];
  bit m_table_valid[NUM_BANKS];
  bit m_table_test[NUM_BANKS];
  int m_band[NUM_BANKS];
  bit m_band_set[NUM_BANKS];
  longint m_last_change[NUM_BANKS];
  longint m_cycle;
  int m_pick[NUM_BANKS];
  bit m_move[NUM_BANKS];
  bit m_direct_pick[NUM_BANKS];
  bit m_pending[NUM_BANKS];
  bit m_direct_age1[NUM_BANKS];
  bit m_direct_age2[NUM_BANKS];
  int m_up[NUM_BANKS];
  int m_down[NUM_BANKS];
  int m_level[NUM_BANKS];
  bit m_fresh[NUM_BANKS];
  codes_m m_codes[NUM_BANKS];
  bit m_code_pending[NUM_BANKS];
  bit m_clamp[NUM_BANKS];
  bit m_clamp_event[NUM_BANKS];
  bit m_boot_wait[NUM_BANKS];
  bit m_boot_go[NUM_BANKS];

  function automatic int sat(input int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  function automatic int signed5(input logic [TRIM_W-1:0] bits);
    return bits[TRIM_W-1] ? int'(bits) - 32 : int'(bits);
  endfunction

  function automatic entry_m to_model(input trim_entry_t entry);
    entry_m result;
    result.bound = int'(entry.bound);
    result.read  = signed5(entry.read);
    result.pv    = signed5(entry.pv);
    result.ev    = signed5(entry.ev);
    return result;
  endfunction

  function automatic codes_m model_codes(input int nominal_ref, input int pv_offset,
                                         input int ev_offset, input bit trimmed,
                                         input entry_m entry);
    codes_m result;
    int     raw;
    result.trimmed = trimmed;
    result.clamped = 1'b0;
    if (!trimmed) begin
      result.nominal = nominal_ref;
      result.pv      = sat(nominal_ref + pv_offset);
      result.ev      = sat(nominal_ref - ev_offset);
      result.blank   = sat(nominal_ref - ev_offset / 2);
      return result;
    end
    raw = nominal_ref + entry.read;
    result.nominal = raw < 2 ? 2 : (raw > 254 ? 254 : raw);
    if (result.nominal != raw) result.clamped = 1'b1;
    raw = sat(nominal_ref + pv_offset + entry.pv);
    result.pv = raw;
    if (raw < result.nominal + 1) begin
      result.pv      = result.nominal + 1;
      result.clamped = 1'b1;
    end
    raw = sat(nominal_ref - ev_offset + entry.ev);
    result.ev = raw;
    if (raw > result.nominal - 2) begin
      result.ev      = result.nominal - 2;
      result.clamped = 1'b1;
    end
    result.blank = result.nominal - (result.nominal - result.ev) / 2;
    return result;
  endfunction

  function automatic bit model_table_ok(input int bank);
    codes_m codes;
    for (int band = 0; band + 1 < BOUNDS; band++) begin
      if (m_table[bank][band].bound >= m_table[bank][band+1].bound) return 1'b0;
    end
    for (int band = 0; band < BANDS; band++) begin
      codes = model_codes(128, 16, 16, 1'b1, m_table[bank][band]);
      if (codes.clamped) return 1'b0;
    end
    return 1'b1;
  endfunction

  // inputs of the cycle, sampled before the edge
  typedef struct {
    bit          temp_valid;
    int          temp_code;
    int          hyst;
    int          dwell;
    int          stale_limit;
    int          nominal;
    int          pv_offset;
    int          ev_offset;
    bit          enable;
    bit          nominal_written;
    bit          enable_written;
    int          nominal_now;
    int          pv_offset_now;
    int          ev_offset_now;
    bit          wr_valid;
    int          wr_bank;
    int          wr_band;
    trim_entry_t wr_entry;
    bit          load_valid[NUM_BANKS];
    bit          load_found[NUM_BANKS];
    trim_table_t load_table[NUM_BANKS];
    bit          clamp_clear[NUM_BANKS];
  } inputs_m;

  function automatic inputs_m sample_inputs();
    inputs_m in;
    in.temp_valid  = temp_valid;
    in.temp_code   = int'(temp_code);
    in.hyst        = int'(regs.hyst);
    in.dwell       = int'(regs.dwell);
    in.stale_limit = int'(regs.stale_limit);
    in.nominal     = reg_nominal_next;
    in.pv_offset   = reg_pv_offset_next;
    in.ev_offset   = reg_ev_offset_next;
    in.enable      = reg_enable_next;
    in.nominal_written = write_nominal >= 0;
    in.enable_written = write_enable >= 0;
    in.nominal_now = reg_nominal;
    in.pv_offset_now = reg_pv_offset;
    in.ev_offset_now = reg_ev_offset;
    in.wr_valid    = table_written;
    in.wr_bank     = write_entry_bank;
    in.wr_band     = write_entry_band;
    in.wr_entry    = entry_written;
    in.load_valid  = '{store_0.load_valid, store_1.load_valid};
    in.load_found  = '{store_0.load_found, store_1.load_found};
    in.load_table  = '{store_0.load_table, store_1.load_table};
    in.clamp_clear = '{regs.clamp_clear[0], regs.clamp_clear[1]};
    return in;
  endfunction

  task automatic model_reset();
    m_sample = 0;
    m_seen = 1'b0;
    m_age = 0;
    m_stale = 1'b0;
    m_stale_event = 1'b0;
    m_enable = 1'b1;
    m_cycle = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int band = 0; band < BANDS; band++) m_table[bank][band] = '{0, 0, 0, 0};
      m_table_valid[bank] = 1'b0;
      m_table_test[bank]  = 1'b0;
      m_band[bank]        = 0;
      m_band_set[bank]    = 1'b0;
      m_last_change[bank] = -100_000;
      m_pick[bank]        = 0;
      m_move[bank]        = 1'b0;
      m_direct_pick[bank] = 1'b0;
      m_pending[bank]     = 1'b1;
      m_direct_age1[bank] = 1'b0;
      m_direct_age2[bank] = 1'b0;
      m_up[bank]          = 0;
      m_down[bank]        = 0;
      m_level[bank]       = 0;
      m_fresh[bank]       = 1'b0;
      m_codes[bank]       = model_codes(128, 16, 16, 1'b0, m_table[bank][0]);
      m_code_pending[bank] = 1'b0;
      m_clamp[bank]       = 1'b0;
      m_clamp_event[bank] = 1'b0;
      m_boot_wait[bank]   = 1'b0;
      m_boot_go[bank]     = 1'b0;
    end
  endtask

  // coverage counts of the cases the bench must reach
  int cover_direct;
  int cover_rise;
  int cover_fall;
  int cover_dwell_hold;
  int cover_stale_hold;
  int cover_cancelled;
  int cover_enable_with_sample;
  int cover_write_with_band;
  int cover_table_with_band;
  int cover_clamp_low;
  int cover_clamp_high;
  int cover_clamp_pv;
  int cover_clamp_ev;
  int cover_boot_sample;
  int cover_boot_stale;

  task automatic model_step(input inputs_m in);
    int     up_new       [NUM_BANKS];
    int     down_new     [NUM_BANKS];
    int     level_new    [NUM_BANKS];
    bit     stale_new;
    bit     activation;
    bit     direct_now;
    bit     move;
    int     pick;
    int     band_new;
    bit     band_set_new;
    bit     trimmed;
    bit     table_take;
    entry_m entry;
    codes_m codes;
    bit     stale_before;

    stale_before = m_stale;

    // bound counts of this cycle, used by the next decision
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      up_new[bank]    = 0;
      down_new[bank]  = 0;
      level_new[bank] = 0;
      for (int index = 0; index < BOUNDS; index++) begin
        if (m_sample > sat(m_table[bank][index].bound + in.hyst)) up_new[bank]++;
        if (m_sample > sat(m_table[bank][index].bound - in.hyst)) down_new[bank]++;
        if (m_sample > m_table[bank][index].bound) level_new[bank]++;
      end
    end

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      activation = (in.enable && !m_enable) ||
          (in.load_valid[bank] && in.load_found[bank] && !m_table_test[bank]) ||
          (in.wr_valid && in.wr_bank == bank && !m_table_test[bank]);

      // band applied at this edge, from the decision of the cycle before
      direct_now = m_direct_pick[bank] && !activation;
      band_new = (m_move[bank] || direct_now) ? m_pick[bank] : m_band[bank];
      if (m_direct_pick[bank] && activation) cover_cancelled++;
      if (direct_now) cover_direct++;

      // decision of this cycle, applied at the next edge
      move = 1'b0;
      pick = m_band[bank];
      if (m_direct_age2[bank]) begin
        pick = m_level[bank];
      end else if (!m_move[bank] && !m_direct_pick[bank] && m_fresh[bank] &&
                   (m_up[bank] > m_band[bank] || m_down[bank] < m_band[bank])) begin
        if (m_cycle + 1 - m_last_change[bank] >= in.dwell) begin
          move = 1'b1;
          pick = m_up[bank] > m_band[bank] ? m_up[bank] : m_down[bank];
          if (m_up[bank] > m_band[bank]) cover_rise++;
          else cover_fall++;
        end else begin
          cover_dwell_hold++;
        end
      end else if (!m_fresh[bank] && m_seen &&
                   (m_up[bank] > m_band[bank] || m_down[bank] < m_band[bank])) begin
        cover_stale_hold++;
      end
      band_set_new = !activation && (direct_now || m_band_set[bank]);
      if (band_new != m_band[bank] && (in.wr_valid || in.nominal != reg_nominal)) begin
        if (in.wr_valid) cover_table_with_band++;
        else cover_write_with_band++;
      end
      if (in.temp_valid && in.enable && !m_enable) cover_enable_with_sample++;

      // The codes load one edge after the state they follow, so this edge
      // takes the registers, band and table that were in force before it.
      trimmed = m_enable && m_table_valid[bank] && m_band_set[bank];
      entry = m_table[bank][m_band[bank]];
      codes = model_codes(in.nominal_now, in.pv_offset_now, in.ev_offset_now, trimmed, entry);
      if (codes.clamped) begin
        if (in.nominal_now + entry.read < 2) cover_clamp_low++;
        else if (in.nominal_now + entry.read > 254) cover_clamp_high++;
        else if (sat(in.nominal_now + in.pv_offset_now + entry.pv) <= codes.nominal)
          cover_clamp_pv++;
        else cover_clamp_ev++;
      end

      // change-pending flag, from the write decodes and the band next state
      table_take = in.load_valid[bank] && in.load_found[bank] && !m_table_test[bank];
      m_code_pending[bank] = in.nominal_written || in.enable_written ||
          (in.wr_valid && in.wr_bank == bank) || table_take || band_new != m_band[bank] ||
          band_set_new != m_band_set[bank];

      // table in use after this edge
      if (in.wr_valid && in.wr_bank == bank) begin
        m_table[bank][in.wr_band] = to_model(in.wr_entry);
        m_table_valid[bank] = 1'b1;
        m_table_test[bank] = 1'b1;
      end else if (table_take) begin
        for (int band = 0; band < BANDS; band++) begin
          m_table[bank][band] = to_model(in.load_table[bank][band]);
        end
        m_table_valid[bank] = 1'b1;
      end
      m_clamp_event[bank] = codes.clamped && (!m_clamp[bank] || in.clamp_clear[bank]);
      m_clamp[bank] = codes.clamped || (m_clamp[bank] && !in.clamp_clear[bank]);
      m_codes[bank] = codes;

      // boot release
      if (!m_boot_go[bank]) begin
        if (in.load_valid[bank] && !in.load_found[bank]) begin
          m_boot_go[bank] = 1'b1;
        end else if (m_boot_wait[bank] && (direct_now || stale_before)) begin
          m_boot_go[bank] = 1'b1;
          if (direct_now) cover_boot_sample++;
          else cover_boot_stale++;
        end
      end
      if (in.load_valid[bank] && in.load_found[bank]) m_boot_wait[bank] = 1'b1;

      // dwell, direct-set pipeline and counts
      if (direct_now || m_move[bank]) m_last_change[bank] = m_cycle;
      m_band[bank]        = band_new;
      m_pick[bank]        = pick;
      m_move[bank]        = move;
      m_direct_pick[bank] = m_direct_age2[bank] && !activation;
      m_band_set[bank]    = band_set_new;
      m_direct_age2[bank] = m_direct_age1[bank] && !activation;
      m_direct_age1[bank] = in.temp_valid && (m_pending[bank] || activation);
      if (in.temp_valid) m_pending[bank] = 1'b0;
      else if (activation) m_pending[bank] = 1'b1;
      m_fresh[bank] = m_seen && !m_stale;
      m_up[bank]    = up_new[bank];
      m_down[bank]  = down_new[bank];
      m_level[bank] = level_new[bank];
    end

    // sample and age
    stale_new = !in.temp_valid && (m_age + 1 > in.stale_limit);
    m_stale_event = stale_new && !m_stale;
    m_stale = stale_new;
    if (in.temp_valid) begin
      m_sample = in.temp_code;
      m_seen   = 1'b1;
      m_age    = 1;
    end else if (m_age < (1 << STALE_W) - 1) begin
      m_age++;
    end
    m_enable = in.enable;
    m_cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR at %0t: %s", $time, message);
    end
  endtask

  task automatic compare();
    eff_codes_t  codes;
    trim_entry_t entry;
    check(
        int'(regs.sample) == m_sample && regs.seen == m_seen && regs.stale == m_stale &&
          regs.stale_event == m_stale_event,
        $sformatf(
        "sample %0d seen %0b stale %0b event %0b, model %0d %0b %0b %0b",
        regs.sample,
        regs.seen,
        regs.stale,
        regs.stale_event,
        m_sample,
        m_seen,
        m_stale,
        m_stale_event
        ));
    check(regs.clamp_event == (m_clamp_event[0] || m_clamp_event[1]), $sformatf(
          "clamp event %0b, model %0b %0b", regs.clamp_event, m_clamp_event[0], m_clamp_event[1]));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      codes = regs.codes[bank];
      check(int'(regs.band[bank]) == m_band[bank], $sformatf(
            "bank %0d band %0d, model %0d", bank, regs.band[bank], m_band[bank]));
      check(
          codes.trimmed == m_codes[bank].trimmed && int'(codes.nominal) == m_codes[bank].nominal &&
            int'(codes.pv) == m_codes[bank].pv && int'(codes.ev) == m_codes[bank].ev &&
            int'(codes.blank) == m_codes[bank].blank,
          $sformatf(
          "bank %0d codes %0b %0d %0d %0d %0d, model %0b %0d %0d %0d %0d",
          bank,
          codes.trimmed,
          codes.nominal,
          codes.pv,
          codes.ev,
          codes.blank,
          m_codes[bank].trimmed,
          m_codes[bank].nominal,
          m_codes[bank].pv,
          m_codes[bank].ev,
          m_codes[bank].blank
          ));
      check(regs.active[bank] == m_codes[bank].trimmed, $sformatf(
            "bank %0d active %0b", bank, regs.active[bank]));
      check(regs.code_pending[bank] == m_code_pending[bank], $sformatf(
            "bank %0d change pending %0b, model %0b", bank, regs.code_pending[bank],
            m_code_pending[bank]));
      check(regs.clamp[bank] == m_clamp[bank], $sformatf(
            "bank %0d clamp %0b, model %0b", bank, regs.clamp[bank], m_clamp[bank]));
      check(
          regs.table_valid[bank] == m_table_valid[bank] &&
            regs.table_test[bank] == m_table_test[bank] &&
            regs.table_ok[bank] == model_table_ok(
          bank), $sformatf(
          "bank %0d table valid %0b test %0b ok %0b, model %0b %0b %0b",
          bank,
          regs.table_valid[bank],
          regs.table_test[bank],
          regs.table_ok[bank],
          m_table_valid[bank],
          m_table_test[bank],
          model_table_ok(
              bank
          )
          ));
      for (int band = 0; band < BANDS; band++) begin
        entry = regs.table_[bank][band];
        check(int'(entry.bound) == m_table[bank][band].bound && signed5(entry.read
              ) == m_table[bank][band].read && signed5(entry.pv
              ) == m_table[bank][band].pv && signed5(entry.ev) == m_table[bank][band].ev, $sformatf(
              "bank %0d table entry %0d differs", bank, band));
      end
    end
    check(store_0.boot_go == m_boot_go[0] && store_1.boot_go == m_boot_go[1], $sformatf(
          "boot_go %0b %0b, model %0b %0b",
          store_0.boot_go,
          store_1.boot_go,
          m_boot_go[0],
          m_boot_go[1]
          ));
    check(
        store_0.use_valid == m_table_valid[0] && store_1.use_valid == m_table_valid[1] &&
          store_0.use_table == regs.table_[0] && store_1.use_table == regs.table_[1],
        "compaction table differs from the table in use");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------
  int sample_rate;
  int write_rate;
  int table_rate;
  int enable_rate;
  int clear_rate;
  int code_center;
  int code_spread;

  function automatic trim_entry_t random_entry(input int band, input bit wide);
    trim_entry_t entry;
    entry.bound = TEMP_W'(band * 32 + 16 + $urandom_range(0, 12) - 6);
    if (wide) begin
      entry.read = trim_t'($urandom_range(0, 31));
      entry.pv   = trim_t'($urandom_range(0, 31));
      entry.ev   = trim_t'($urandom_range(0, 31));
    end else begin
      entry.read = trim_t'(int'($urandom_range(0, 8)) - 4);
      entry.pv   = trim_t'(int'($urandom_range(0, 8)) - 4);
      entry.ev   = trim_t'(int'($urandom_range(0, 8)) - 4);
    end
    return entry;
  endfunction

  function automatic trim_table_t random_table(input bit wide);
    trim_table_t result;
    for (int band = 0; band < BANDS; band++) result[band] = random_entry(band, wide);
    return result;
  endfunction

  function automatic int random_code();
    unique case ($urandom_range(
        0, 9
    ))
      0: return $urandom_range(0, 6);
      1: return $urandom_range(249, 255);
      default: return $urandom_range(0, 255);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drive and check
  // ---------------------------------------------------------------------------
  bit model_on;

  always @(posedge clk) begin
    inputs_m in;
    if (model_on) begin
      in = sample_inputs();
      model_step(in);
    end
  end

  always @(negedge clk) begin
    if (model_on && rst_n) compare();
  end

  task automatic idle_inputs();
    temp_valid         = 1'b0;
    write_nominal      = -1;
    write_pv_offset    = -1;
    write_ev_offset    = -1;
    write_enable       = -1;
    write_table        = 1'b0;
    write_master       = $urandom_range(0, 1);
    write_data         = $urandom();
    write_strb         = $urandom();
    other_data         = $urandom();
    other_strb         = $urandom();
    other_bank         = $urandom();
    other_band         = $urandom();
    other_entry        = $urandom();
    other_store        = $urandom();
    regs.clamp_clear   = '0;
    store_0.load_valid = 1'b0;
    store_1.load_valid = 1'b0;
  endtask

  // Data and strobes of both masters change every cycle, and must not reach
  // the codes without a write. A write places its field in its own lane.
  task automatic place_write(input bit partial);
    if (write_nominal >= 0) write_data[REF_W-1:0] = ref_t'(write_nominal);
    if (write_pv_offset >= 0) write_data[REF_W-1:0] = ref_t'(write_pv_offset);
    if (write_ev_offset >= 0) write_data[REF_W-1:0] = ref_t'(write_ev_offset);
    if (write_enable >= 0) write_data[0] = write_enable[0];
    if (write_table) write_data = entry_word(write_entry) | ($urandom() & 32'hE0E0_E000);
    if (!partial) write_strb = '1;
  endtask

  // TRIM_CTRL write in the next cycle
  task automatic enable_cycle(input bit value);
    @(negedge clk);
    idle_inputs();
    write_enable = int'(value);
    place_write(1'b0);
  endtask

  // one cycle of random requests, changed after the falling edge
  task automatic random_cycle();
    @(negedge clk);
    idle_inputs();
    temp_code = TEMP_W'(sat(code_center + int'($urandom_range(0, 2 * code_spread)) - code_spread));
    if ($urandom_range(0, 999) < sample_rate) temp_valid = 1'b1;
    // one register written in a cycle
    if ($urandom_range(0, 999) < write_rate) begin
      unique case ($urandom_range(
          0, 2
      ))
        0: write_nominal = random_code();
        1: write_pv_offset = $urandom_range(0, 3) == 0 ? random_code() : $urandom_range(0, 40);
        default:
        write_ev_offset = $urandom_range(0, 3) == 0 ? random_code() : $urandom_range(0, 40);
      endcase
    end else if ($urandom_range(0, 999) < enable_rate) begin
      write_enable = $urandom_range(0, 1);
    end else if ($urandom_range(0, 999) < table_rate) begin
      write_table      = 1'b1;
      write_entry_bank = $urandom_range(0, 1);
      write_entry_band = $urandom_range(0, BANDS - 1);
      write_entry      = random_entry(write_entry_band, $urandom_range(0, 2) == 0);
    end

    // One write in eight leaves some lanes out.
    place_write($urandom_range(0, 7) == 0);
    if ($urandom_range(0, 999) < clear_rate) regs.clamp_clear = NUM_BANKS'($urandom_range(1, 3));
    if ($urandom_range(0, 999) < 40) code_center = $urandom_range(0, 255);
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    model_on = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n    = 1'b1;
    model_on = 1'b1;

    // reset values, before the first edge out of reset
    #1ps compare();
  endtask

  // ---------------------------------------------------------------------------
  // Trimmed code arithmetic against eff_codes
  // ---------------------------------------------------------------------------
  // The unit forms its clamps from sums side by side. Every nominal and pv
  // code is compared with the ev code held below its clamp, and every ev code
  // with the pv code held above it, so each clamp flag is seen alone.
  task automatic sweep_codes();
    eff_codes_t  expected;
    eff_codes_t  formed;
    logic        expected_clamp;
    logic        formed_clamp;
    eff_codes_t  table_formed;
    logic        table_clamp;
    longint      table_differ;
    trim_entry_t entry;
    longint      differ;
    differ = 0;
    table_differ = 0;
    for (int nominal = 0; nominal < 256; nominal++) begin
      for (int offset = 0; offset < 256; offset++) begin
        for (int read = -16; read < 16; read++) begin
          for (int trim = -16; trim < 16; trim++) begin
            for (int side = 0; side < 2; side++) begin
              entry.bound = '0;
              entry.read = trim_t'(read);
              entry.pv = trim_t'(side == 0 ? trim : 15);
              entry.ev = trim_t'(side == 0 ? -16 : trim);
              expected = eff_codes(
                  ref_t'(nominal),
                  side == 0 ? ref_t'(offset) : 8'd255,
                  side == 0 ? 8'd255 : ref_t'(offset),
                  1'b1,
                  entry,
                  expected_clamp
              );
              formed = cbr_trim_pkg::trim_codes(
                  cbr_trim_pkg::keep_sums(
                      ref_t'(nominal),
                      side == 0 ? ref_t'(offset) : 8'd255,
                      side == 0 ? 8'd255 : ref_t'(offset),
                      entry
                  ),
                  formed_clamp
              );
              // the form of a table entry write, with narrow compares
              table_formed = cbr_trim_pkg::codes_of_terms(
                  cbr_trim_pkg::table_terms(
                      ref_t'(nominal),
                      side == 0 ? ref_t'(offset) : 8'd255,
                      side == 0 ? 8'd255 : ref_t'(offset),
                      entry.read,
                      entry.pv,
                      entry.ev
                  ),
                  table_clamp
              );
              if (table_formed.nominal != expected.nominal || table_formed.pv != expected.pv ||
                  table_formed.ev != expected.ev || table_clamp != expected_clamp) begin
                table_differ++;
                if (table_differ <= 5) begin
                  $display(
                      "ERROR table codes of %0d %0d %0d %0d side %0d: %0d %0d %0d %0b, eff_codes %0d %0d %0d %0b",
                      nominal, offset, read, trim, side, table_formed.nominal, table_formed.pv,
                      table_formed.ev, table_clamp, expected.nominal, expected.pv, expected.ev,
                      expected_clamp);
                end
              end
              if (formed.nominal != expected.nominal || formed.pv != expected.pv ||
                  formed.ev != expected.ev || formed_clamp != expected_clamp) begin
                differ++;
                if (differ <= 5) begin
                  $display(
                      "ERROR codes of %0d %0d %0d %0d side %0d: %0d %0d %0d %0b, eff_codes %0d %0d %0d %0b",
                      nominal, offset, read, trim, side, formed.nominal, formed.pv, formed.ev,
                      formed_clamp, expected.nominal, expected.pv, expected.ev, expected_clamp);
                end
              end
            end
          end
        end
      end
    end
    check(differ == 0, $sformatf("%0d trimmed code sets differ from eff_codes", differ));
    check(table_differ == 0, $sformatf(
          "%0d trimmed code sets of a table write differ from eff_codes", table_differ));
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    rst_n              = 1'b0;
    model_on           = 1'b0;
    temp_code          = '0;
    regs.hyst          = TRIM_HYST_RESET;
    regs.dwell         = DWELL_W'(24);
    regs.stale_limit   = STALE_W'(400);
    write_entry_bank   = 0;
    write_entry_band   = 0;
    write_entry        = '0;
    store_0.load_found = 1'b0;
    store_1.load_found = 1'b0;
    store_0.load_table = '0;
    store_1.load_table = '0;
    code_center        = 128;
    code_spread        = 40;
    idle_inputs();

    sweep_codes();

    // Boot: bank 0 finds a table and waits for a sample, bank 1 is blank.
    reset_unit();
    repeat (20) @(negedge clk);
    store_0.load_valid = 1'b1;
    store_0.load_found = 1'b1;
    store_0.load_table = random_table(1'b0);
    store_1.load_valid = 1'b1;
    store_1.load_found = 1'b0;
    @(negedge clk);
    idle_inputs();
    repeat (30) @(negedge clk);
    temp_code  = 8'd90;
    temp_valid = 1'b1;
    @(negedge clk);
    idle_inputs();
    repeat (10) @(negedge clk);

    // Boot with a silent sensor: bank 1 is released by the stale flag.
    reset_unit();
    store_1.load_valid = 1'b1;
    store_1.load_found = 1'b1;
    store_1.load_table = random_table(1'b0);
    store_0.load_valid = 1'b1;
    store_0.load_found = 1'b1;
    store_0.load_table = random_table(1'b1);
    @(negedge clk);
    idle_inputs();
    repeat (int'(regs.stale_limit) + 20) @(negedge clk);

    // Random traffic in phases of different rates and settings.
    for (int phase = 0; phase < 16; phase++) begin
      sample_rate = phase % 4 == 0 ? 300 : (phase % 4 == 1 ? 60 : 8);
      write_rate = phase % 3 == 0 ? 5 : 60;
      table_rate = phase % 2 == 0 ? 4 : 30;
      enable_rate = phase % 5 == 0 ? 20 : 2;
      clear_rate = 20;
      code_spread = phase % 2 == 0 ? 10 : 60;
      regs.hyst = TEMP_W'($urandom_range(0, 12));
      regs.dwell = DWELL_W'($urandom_range(1, 60));
      regs.stale_limit = STALE_W'($urandom_range(30, 600));
      if (phase % 4 == 3) reset_unit();
      if (phase % 4 == 3) begin
        store_0.load_valid = 1'b1;
        store_0.load_found = $urandom_range(0, 1);
        store_0.load_table = random_table($urandom_range(0, 1));
        store_1.load_valid = 1'b1;
        store_1.load_found = 1'b1;
        store_1.load_table = random_table($urandom_range(0, 1));
        @(negedge clk);
        idle_inputs();
      end
      repeat (RANDOM_CYCLES / 16) random_cycle();
    end

    // A move held by the dwell stays held once the sensor is stale.
    regs.stale_limit = STALE_W'(30);
    regs.dwell       = DWELL_W'(1);
    @(negedge clk);
    idle_inputs();
    temp_code  = 8'd250;
    temp_valid = 1'b1;
    repeat (20) begin
      @(negedge clk);
      idle_inputs();
    end
    regs.dwell = DWELL_W'(1000);
    temp_code  = 8'd5;
    temp_valid = 1'b1;
    repeat (80) begin
      @(negedge clk);
      idle_inputs();
    end

    // An enable rise that meets the direct set of the sample after an
    // earlier rise cancels it.
    for (int gap = 0; gap < 6; gap++) begin
      enable_cycle(1'b0);
      enable_cycle(1'b1);
      @(negedge clk);
      idle_inputs();
      temp_valid = 1'b1;
      enable_cycle(1'b0);
      repeat (gap) begin
        @(negedge clk);
        idle_inputs();
      end
      enable_cycle(1'b1);
    end

    @(negedge clk);
    idle_inputs();
    repeat (LAG + 2) @(negedge clk);

    $display("cover direct %0d rise %0d fall %0d dwell hold %0d stale hold %0d cancelled %0d",
             cover_direct, cover_rise, cover_fall, cover_dwell_hold, cover_stale_hold,
             cover_cancelled);
    $display("cover enable with sample %0d write with band %0d table with band %0d",
             cover_enable_with_sample, cover_write_with_band, cover_table_with_band);
    $display("cover clamp low %0d high %0d pv %0d ev %0d, boot by sample %0d by stale %0d",
             cover_clamp_low, cover_clamp_high, cover_clamp_pv, cover_clamp_ev, cover_boot_sample,
             cover_boot_stale);
    check(
        cover_direct > 0 && cover_rise > 0 && cover_fall > 0 && cover_dwell_hold > 0 &&
          cover_stale_hold > 0 && cover_cancelled > 0,
        "band cases not all reached");
    check(cover_enable_with_sample > 0 && cover_write_with_band > 0 && cover_table_with_band > 0,
          "same-cycle cases not all reached");
    check(cover_clamp_low > 0 && cover_clamp_high > 0 && cover_clamp_pv > 0 && cover_clamp_ev > 0,
          "clamps not all reached");
    check(cover_boot_sample > 0 && cover_boot_stale > 0, "boot releases not all reached");

    if (errors == 0) $display("PASS cbr_temp_trim_tb (%0d checks)", checks);
    else $display("FAIL cbr_temp_trim_tb (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

endmodule
