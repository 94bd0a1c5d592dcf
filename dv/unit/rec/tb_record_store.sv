// =============================================================================
// tb_record_store.sv : record store unit testbench
// =============================================================================

module tb_record_store;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench constants
  // ---------------------------------------------------------------------------
  localparam int LOG_LINES = LOG_SLOTS * RECORD_COPIES;
  localparam int AREA_LINES = RECORD_COPIES * TRIM_AREA_LINES;
  localparam int SECTOR_LINES = TRIM_AREA_LINE + AREA_LINES;
  localparam int THIRD_LINE = TRIM_AREA_LINE + (RECORD_COPIES - 1) * TRIM_AREA_LINES;
  localparam int MODEL_LINES = 2 * SECTOR_LINES;
  localparam int WORD_BYTES = TRIM_WORD_W / 8 - 4;
  localparam int BOOT_LIMIT = 100_000;
  localparam int WRITE_LIMIT = 20_000;
  localparam int TEAR_CELLS_MAX = 3;

  typedef struct {
    bit               exact;
    bit               trim_exact;
    bit               trim_found;
    trim_table_t      trim_table;
    bit               active;
    spare_table_t     table_;
    logic [SEQ_W-1:0] seq;
    int               next_slot;
    bit               rewrite;
    bit               rec_error;
    int               rewrite_slot;
    bit               rewrite_compact;
    line_t            rewrite_record;
    bit               rewrite_sector;
    bit               finish_after;
    line_t            finish_record;
    bit               clear;
    bit               passed;
    ecc_mode_e        mode;
  } boot_expect_t;

  // one sector's log as the boot sees it
  typedef struct {
    int               top;
    bit               zero;
    int               chosen;
    bit               clean;
    bit               whole;
    bit               stable;
    bit               any_whole;
    bit               any_stable;
    bit               third_any;
    bit               uncertain_any;
    bit               uncertain_above;
    spare_table_t     table_;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] first_seq;
    ecc_mode_e        mode;
  } sector_view_t;

  typedef struct {
    bit               found;
    bit               written;
    bit               exact;
    logic [SEQ_W-1:0] seq;
    trim_table_t      table_;
  } trim_view_t;

  typedef struct {
    pe_op_e     op;
    maddr_t     addr;
    line_t      data;
    pe_status_e status;
  } pe_log_t;

  typedef struct {
    int        due;
    codeword_t raw;
    line_t     data;
    bit        single;
    bit        double_error;
  } response_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg = CFG_RESET;
  int   cycle = 0;
  int   errors = 0;
  int   expect_sector = 0;

  // REC_MODE.STORE as the bench last set it or saw the boot set it
  ecc_mode_e expect_store = MODE_SECDED;

  // trim word vectors, good tables and bad words
  trim_table_t            trim_vectors_good     [$];
  logic [TRIM_WORD_W-1:0] trim_vectors_bad_words[$];

  always #1 clk = ~clk;

  cbr_bank_if rd ();
  cbr_pe_if pe ();
  cbr_cam_upd_if cam ();
  cbr_rec_if rec_regs ();
  cbr_rec_if rec_repair ();
  cbr_trim_if trim ();
  cbr_disturb_if disturb ();

  assign disturb.cleared = 1'b1;

  cbr_record_store #(
      .BANK_ID(0)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rd        (rd),
      .pe        (pe),
      .cam       (cam),
      .rec_regs  (rec_regs),
      .rec_repair(rec_repair),
      .trim      (trim),
      .disturb   (disturb)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Information block model
  // ---------------------------------------------------------------------------
  // Each line of the log and trim area of both sectors keeps the codeword it
  // was last programmed with, the cells that are programmed, torn cells that
  // read 0 at the blank-check code and at random at nominal, and weak cells
  // among the programmed ones, which read 0 at nominal but 1 at the
  // program-verify code. Sector 1 follows sector 0 in the arrays.
  codeword_t line_target[MODEL_LINES];
  codeword_t line_prog  [MODEL_LINES];
  codeword_t line_torn  [MODEL_LINES];
  codeword_t line_weak  [MODEL_LINES];

  function automatic check_t check_bits(input line_t data);
    check_t parity;
    check_t ones_parity;
    parity      = '0;
    ones_parity = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      parity[bit_index%CHECK_W] ^= data[bit_index];
      ones_parity[bit_index%CHECK_W] ^= 1'b1;
    end
    return ~(parity ^ ones_parity);
  endfunction

  function automatic codeword_t encode(input line_t data);
    return {check_bits(data), data};
  endfunction

  // bitwise CRC-32, zlib polynomial, body sent most significant byte first
  function automatic logic [31:0] crc32_bytes(input logic [223:0] body, input int bytes);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = bytes - 1; byte_index >= 0; byte_index--) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ body[byte_index*8+bit_index]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] crc32_body(input logic [95:0] body);
    return crc32_bytes(224'(body), 12);
  endfunction

  // trim area word, written field by field from the layout
  function automatic logic [TRIM_WORD_W-1:0] make_trim_word(input logic [SEQ_W-1:0] seq,
                                                             input trim_table_t table_in);
    logic [TRIM_WORD_W-1:0] word;
    word = '0;
    word[255:252] = 4'h5;
    word[251:240] = seq;
    for (int band = 0; band < BANDS; band++) begin
      word[48+24*band+:24] = {
        table_in[band].bound, table_in[band].read, table_in[band].pv, table_in[band].ev, 1'b0
      };
    end
    word[31:0] = crc32_bytes(word[255:32], WORD_BYTES);
    return word;
  endfunction

  // table rules of the specification, on the reset codes 128, 16 and 16
  function automatic bit bench_table_ok(input trim_table_t table_in);
    for (int band = 0; band < BANDS - 2; band++)
    if (table_in[band].bound >= table_in[band+1].bound) return 1'b0;
    for (int band = 0; band < BANDS; band++) begin
      int nominal;
      int pv;
      int ev;
      nominal = 128 + int'(table_in[band].read);
      pv      = 144 + int'(table_in[band].pv);
      ev      = 112 + int'(table_in[band].ev);
      if (nominal < 2 || nominal > 254) return 1'b0;
      if (pv < nominal + 1 || ev > nominal - 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic trim_table_t word_table(input logic [TRIM_WORD_W-1:0] word);
    trim_table_t table_out;
    for (int band = 0; band < BANDS; band++) begin
      table_out[band].bound = word[48+24*band+16+:8];
      table_out[band].read  = word[48+24*band+11+:5];
      table_out[band].pv    = word[48+24*band+6+:5];
      table_out[band].ev    = word[48+24*band+1+:5];
    end
    return table_out;
  endfunction

  // record types written out here rather than taken from the package
  function automatic logic [3:0] mode_type(input ecc_mode_e mode);
    return (mode == MODE_BCH) ? 4'hB : 4'hA;
  endfunction

  function automatic line_t make_record(input logic [SEQ_W-1:0] seq, input spare_table_t table_in,
                                        input ecc_mode_e mode = MODE_SECDED);
    logic [95:0] body;
    body = {mode_type(mode), seq, table_in};
    return {body, crc32_body(body)};
  endfunction

  // a record of any type with a good CRC
  function automatic line_t make_typed(input logic [3:0] rtype, input logic [SEQ_W-1:0] seq,
                                       input spare_table_t table_in);
    logic [95:0] body;
    body = {rtype, seq, table_in};
    return {body, crc32_body(body)};
  endfunction

  function automatic int log_index(input int slot, input int copy);
    return copy * LOG_SLOTS + slot;
  endfunction

  function automatic int at(input int sector, input int line);
    return sector * SECTOR_LINES + line;
  endfunction

  function automatic void erase_log();
    for (int line = 0; line < MODEL_LINES; line++) begin
      line_target[line] = '1;
      line_prog[line]   = '0;
      line_torn[line]   = '0;
      line_weak[line]   = '0;
    end
  endfunction

  function automatic void put_line(input int line, input line_t data);
    line_target[line] = encode(data);
    line_prog[line]   = ~line_target[line];
    line_torn[line]   = '0;
    line_weak[line]   = '0;
  endfunction

  function automatic void put_slot(input int slot, input line_t data);
    for (int copy = 0; copy < RECORD_COPIES; copy++) put_line(log_index(slot, copy), data);
  endfunction

  function automatic void put_slot_in(input int sector, input int slot, input line_t data);
    for (int copy = 0; copy < RECORD_COPIES; copy++)
    put_line(at(sector, log_index(slot, copy)), data);
  endfunction

  function automatic void put_trim_copy(input int sector, input int copy,
                                        input logic [TRIM_WORD_W-1:0] word);
    put_line(at(sector, TRIM_AREA_LINE + 2 * copy), word[TRIM_WORD_W-1:DATA_W]);
    put_line(at(sector, TRIM_AREA_LINE + 2 * copy + 1), word[DATA_W-1:0]);
  endfunction

  function automatic void put_trim(input int sector, input logic [TRIM_WORD_W-1:0] word);
    for (int copy = 0; copy < RECORD_COPIES; copy++) put_trim_copy(sector, copy, word);
  endfunction

  // cells as read with every torn cell at one value
  function automatic codeword_t read_fixed(input int line, input bit torn_value);
    return ~line_prog[line] & (~line_torn[line] | {CODE_W{torn_value}});
  endfunction

  // Only programmed cells that are not weak reach the program-verify code.
  function automatic codeword_t read_verify(input int line);
    return ~(line_prog[line] & ~line_weak[line]);
  endfunction

  function automatic codeword_t read_cells(input int line, input bit erase_verify);
    codeword_t cells;
    for (int cell_index = 0; cell_index < CODE_W; cell_index++) begin
      if (line_prog[line][cell_index]) cells[cell_index] = 1'b0;
      else if (line_torn[line][cell_index])
        cells[cell_index] = erase_verify ? 1'b0 : 1'($urandom_range(1));
      else cells[cell_index] = 1'b1;
    end
    return cells;
  endfunction

  // Decoder behaviour by error count against the programmed codeword. Three or
  // more errors alias to a single or double outcome as a Hamming decoder would.
  function automatic void decode(input int line, input codeword_t raw, output line_t data,
                                 output bit single, output bit double_error);
    codeword_t errors_seen;
    int        count;
    errors_seen  = raw ^ line_target[line];
    count        = $countones(errors_seen);
    data         = raw[DATA_W-1:0];
    single       = 1'b0;
    double_error = 1'b0;
    if (count == 1) begin
      single = 1'b1;
      data   = line_target[line][DATA_W-1:0];
    end else if (count > 0 && count % 2 == 0) begin
      double_error = 1'b1;
    end else if (count > 1) begin
      single = 1'b1;
      data[(line*7+count)%DATA_W] ^= 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Trim unit stub
  // ---------------------------------------------------------------------------
  // boot_go follows the load after go_delay cycles. The table in use follows
  // the loaded one unless use_forced is set.
  bit          load_seen = 1'b0;
  bit          go_seen = 1'b0;
  int          load_count = 0;
  bit          load_found_seen = 1'b0;
  trim_table_t load_table_seen = '0;
  int          go_delay = 3;
  int          go_timer = 0;
  bit          use_forced = 1'b0;
  bit          forced_valid = 1'b0;
  trim_table_t forced_table = '0;
  bit          loaded_valid = 1'b0;
  trim_table_t loaded_table = '0;

  assign trim.boot_go   = go_seen;
  assign trim.use_valid = use_forced ? forced_valid : loaded_valid;
  assign trim.use_table = use_forced ? forced_table : loaded_table;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_seen    <= 1'b0;
      go_seen      <= 1'b0;
      go_timer     <= 0;
      loaded_valid <= 1'b0;
      loaded_table <= '0;
    end else begin
      if (trim.load_valid) begin
        if (load_seen) begin
          $error("second trim load in one boot");
          errors++;
        end
        load_seen       <= 1'b1;
        load_count      <= load_count + 1;
        load_found_seen <= trim.load_found;
        load_table_seen <= trim.load_table;
        loaded_valid    <= trim.load_found;
        loaded_table    <= trim.load_found ? trim.load_table : '0;
        go_timer        <= go_delay;
      end else if (load_seen && !go_seen) begin
        if (go_timer == 0) go_seen <= 1'b1;
        else go_timer <= go_timer - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank read stub
  // ---------------------------------------------------------------------------
  response_t rsp_queue              [$];
  int        rd_ready_percent = 70;
  int        rd_latency_max = 14;
  int        last_due = 0;
  logic      rd_ready_random = 1'b0;
  ref_t      ev_ref;
  ref_t      pv_ref;
  ref_t      pass_nominal;
  ref_t      pass_verify;
  ref_t      pass_blank;
  ref_t      trim_nominal;
  ref_t      trim_blank;
  logic      go_seen_q = 1'b0;

  assign ev_ref = (cfg.nominal_ref >= (cfg.ev_offset >> 1)) ? cfg.nominal_ref - (cfg.ev_offset >> 1) : '0;
  assign pv_ref = (int'(cfg.nominal_ref) + int'(cfg.pv_offset) > 255) ? 8'd255 :
                  cfg.nominal_ref + cfg.pv_offset;

  // Codes of each pass: the trim pass at the codes seen when the reset ends,
  // the log pass at those seen with boot_go.
  always @(posedge clk) begin
    if (!rst_n) begin
      trim_nominal <= cfg.nominal_ref;
      trim_blank   <= ev_ref;
    end else if (trim.boot_go && !go_seen_q) begin
      pass_nominal <= cfg.nominal_ref;
      pass_verify  <= pv_ref;
      pass_blank   <= ev_ref;
    end
  end

  always @(posedge clk) go_seen_q <= rst_n && trim.boot_go;
  assign rd.req_ready = rd_ready_random;
  assign rd.rsp_syndrome = '0;

  always @(posedge clk) begin
    rd.rsp_valid <= 1'b0;
    if (!rst_n) begin
      rsp_queue.delete();
      rd_ready_random <= 1'b0;
      last_due = 0;
    end else begin
      rd_ready_random <= ($urandom_range(99) < rd_ready_percent);

      if (rd.req_valid && rd.req_ready) begin
        response_t response;
        int        line;
        int        sector;
        bit        erase_verify;
        bit        program_verify;
        line   = int'(rd.req_addr.line);
        sector = int'(rd.req_addr.psect) - PSECT_INFO_BASE;
        if (sector < 0 || sector > 1 || line >= SECTOR_LINES ||
            (line >= LOG_LINES && line < TRIM_AREA_LINE) ||
            rd.req_op != OP_READ || rd.req_votes != VOTE_1) begin
          $error("read request outside the log: psect %0d line %0d", rd.req_addr.psect, line);
          errors++;
          line   = 0;
          sector = 0;
        end

        // trim areas first, then the logs after boot_go
        // trim areas at the boot codes, and again at the log codes after them
        if (line >= TRIM_AREA_LINE &&
            (load_seen ? !go_seen || (rd.req_ref != pass_nominal && rd.req_ref != pass_blank) :
                         rd.req_ref != trim_nominal && rd.req_ref != trim_blank)) begin
          $error("trim area read at code %0d", rd.req_ref);
          errors++;
        end
        if (line < LOG_LINES && !go_seen) begin
          $error("log read before boot_go");
          errors++;
        end
        line = at(sector, line);

        program_verify = 1'b0;
        if (int'(rd.req_addr.line) < LOG_LINES && rd.req_ref == pass_blank) erase_verify = 1'b1;
        else if (int'(rd.req_addr.line) < LOG_LINES && rd.req_ref == pass_nominal)
          erase_verify = 1'b0;
        else if (int'(rd.req_addr.line) < LOG_LINES && rd.req_ref == pass_verify) begin
          erase_verify   = 1'b0;
          program_verify = 1'b1;
        end
        else if (int'(rd.req_addr.line) >= TRIM_AREA_LINE && rd.req_ref == trim_nominal)
          erase_verify = 1'b0;
        else if (int'(rd.req_addr.line) >= TRIM_AREA_LINE && rd.req_ref == trim_blank)
          erase_verify = 1'b1;
        else if (int'(rd.req_addr.line) >= TRIM_AREA_LINE && rd.req_ref == pass_nominal)
          erase_verify = 1'b0;
        else if (int'(rd.req_addr.line) >= TRIM_AREA_LINE && rd.req_ref == pass_blank)
          erase_verify = 1'b1;
        else begin
          $error("read at unexpected code %0d", rd.req_ref);
          errors++;
          erase_verify = 1'b0;
        end
        response.raw = program_verify ? read_verify(line) : read_cells(line, erase_verify);
        decode(line, response.raw, response.data, response.single, response.double_error);
        response.due = cycle + 2 + $urandom_range(rd_latency_max);
        if (response.due <= last_due) response.due = last_due + 1;
        last_due = response.due;
        rsp_queue.push_back(response);
      end

      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle) begin
        response_t head;
        head = rsp_queue.pop_front();
        rd.rsp_valid  <= 1'b1;
        rd.rsp_status <= RSP_OK;
        rd.rsp_raw    <= head.raw;
        rd.rsp_voted  <= head.raw;
        rd.rsp_data   <= head.data;
        rd.rsp_single <= head.single;
        rd.rsp_double <= head.double_error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Program engine stub
  // ---------------------------------------------------------------------------
  pe_log_t    pe_log                     [$];
  logic       pe_busy = 1'b0;
  int         pe_due = 0;
  pe_status_e pe_result = PE_OK;
  logic       pe_ready_random = 1'b0;
  int         pe_count = 0;
  int         tear_at = -1;
  int         fail_at                    [$];
  pe_status_e fail_status = PE_EXHAUSTED;
  logic       power_cut = 1'b0;

  assign pe.cmd_ready = pe_ready_random && !pe_busy && !power_cut;

  function automatic pe_status_e program_line(input int line, input line_t data, input bit tear,
                                              input bit fail_copy);
    codeword_t target;
    codeword_t pulse;
    int        torn_cells;
    target = encode(data);
    if (|(target & (line_prog[line] | line_torn[line]))) return PE_NOT_BLANK;
    line_target[line] = target;
    pulse = ~target;
    if (tear || fail_copy) begin
      // leave a few of the cells to program only partly moved
      torn_cells = tear ? 1 + $urandom_range(TEAR_CELLS_MAX - 1) : 1;
      for (int cell_index = 0; cell_index < CODE_W && torn_cells > 0; cell_index++) begin
        if (pulse[cell_index] && $urandom_range(3) == 0) begin
          pulse[cell_index] = 1'b0;
          line_torn[line][cell_index] = 1'b1;
          torn_cells--;
        end
      end
    end
    line_prog[line] |= pulse;
    line_weak[line] &= ~pulse;
    return fail_copy ? fail_status : PE_OK;
  endfunction

  // A cut or failed erase leaves each programmed cell of the sector
  // programmed, weak or erased, at random but fixed, so a later boot reads it
  // one way at each code.
  function automatic pe_status_e erase_sector(input int sector, input bit tear, input bit fail);
    for (int line = 0; line < SECTOR_LINES; line++) begin
      int index;
      index = at(sector, line);
      if (tear || fail) begin
        for (int cell_index = 0; cell_index < CODE_W; cell_index++) begin
          int outcome;
          outcome = $urandom_range(2);
          if (outcome == 0) line_prog[index][cell_index] = 1'b0;
          else if (outcome == 1 && line_prog[index][cell_index])
            line_weak[index][cell_index] = 1'b1;
        end
        line_torn[index] = '0;
      end else begin
        line_target[index] = '1;
        line_prog[index]   = '0;
        line_torn[index]   = '0;
        line_weak[index]   = '0;
      end
    end
    return fail ? fail_status : PE_OK;
  endfunction

  always @(posedge clk) begin
    pe.done <= 1'b0;
    if (!rst_n) begin
      pe_busy         <= 1'b0;
      pe_ready_random <= 1'b0;
      power_cut       <= 1'b0;
    end else begin
      pe_ready_random <= ($urandom_range(99) < 60);
      if (pe.cmd_valid && pe.cmd_ready) begin
        pe_log_t entry;
        int      line;
        int      sector;
        bit      tear;
        bit      fail_copy;
        line   = int'(pe.cmd_addr.line);
        sector = int'(pe.cmd_addr.psect) - PSECT_INFO_BASE;
        if (sector < 0 || sector > 1 || pe.cmd_lsect_valid ||
            (pe.cmd_op == PE_PROG && (line >= SECTOR_LINES ||
                                      (line >= LOG_LINES && line < TRIM_AREA_LINE))) ||
            (pe.cmd_op != PE_PROG && pe.cmd_op != PE_ERASE)) begin
          $error("command outside the information block: psect %0d line %0d", pe.cmd_addr.psect,
                 line);
          errors++;
          line   = 0;
          sector = 0;
        end
        tear = (pe_count == tear_at);
        fail_copy = 1'b0;
        foreach (fail_at[index]) if (fail_at[index] == pe_count) fail_copy = 1'b1;
        entry.op     = pe.cmd_op;
        entry.addr   = pe.cmd_addr;
        entry.data   = pe.cmd_data;
        if (pe.cmd_op == PE_ERASE) entry.status = erase_sector(sector, tear, fail_copy);
        else entry.status = program_line(at(sector, line), pe.cmd_data, tear, fail_copy);
        pe_log.push_back(entry);
        pe_count++;
        if (tear) begin
          power_cut <= 1'b1;
        end else begin
          pe_busy   <= 1'b1;
          pe_due    <= cycle + 4 + $urandom_range(30);
          pe_result <= entry.status;
        end
      end else if (pe_busy && cycle >= pe_due) begin
        pe_busy   <= 1'b0;
        pe.done   <= 1'b1;
        pe.status <= pe_result;
        pe.pulses <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CAM stub
  // ---------------------------------------------------------------------------
  logic [SPARES-1:0]              shadow_valid;
  logic [SPARES-1:0][LSECT_W-1:0] shadow_lsect;
  logic [SPARES-1:0]              active_valid;
  logic [SPARES-1:0][LSECT_W-1:0] active_lsect;
  int                             swap_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_lsect <= '0;
      active_valid <= '0;
      active_lsect <= '0;
      cam.swapped  <= 1'b0;
    end else begin
      cam.swapped <= cam.swap;
      if (cam.sh_we) begin
        shadow_valid[cam.sh_spare] <= cam.sh_valid;
        shadow_lsect[cam.sh_spare] <= cam.sh_lsect;
      end
      if (cam.swap) begin
        active_valid <= shadow_valid;
        active_lsect <= shadow_lsect;
        swap_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference record model
  // ---------------------------------------------------------------------------
  function automatic bit record_ok(input line_t record);
    record_t fields;
    fields = record_t'(record);
    if (fields.rtype != 4'hA && fields.rtype != 4'hB) return 1'b0;
    if (crc32_body(record[DATA_W-1:32]) != fields.crc) return 1'b0;
    for (int first = 0; first < SPARES; first++) begin
      for (int second = first + 1; second < SPARES; second++)
      if (fields.table_[first].state inside {SPARE_MAPPED, SPARE_HOME} &&
            fields.table_[second].state inside {SPARE_MAPPED, SPARE_HOME} &&
            fields.table_[first].lsect == fields.table_[second].lsect)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Torn cells make a slot's nominal reads uncertain. The view of a sector is
  // exact only when every uncertain slot lies below its chosen slot. A slot is
  // stable when copies 0 and 1 read at the program-verify code decode without
  // a double error to the voted record.
  function automatic sector_view_t view_sector(input int sector);
    sector_view_t view;
    line_t        voted;
    view.top             = -1;
    view.zero            = 1'b0;
    view.chosen          = -1;
    view.clean           = 1'b0;
    view.whole           = 1'b0;
    view.stable          = 1'b0;
    view.any_whole       = 1'b0;
    view.any_stable      = 1'b0;
    view.third_any       = 1'b0;
    view.uncertain_any   = 1'b0;
    view.uncertain_above = 1'b0;
    view.table_          = '0;
    view.seq             = '0;
    view.first_seq       = '0;
    view.mode            = MODE_SECDED;
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      line_t data     [RECORD_COPIES];
      bit    error    [RECORD_COPIES];
      bit    fault    [RECORD_COPIES];
      bit    nonblank;
      bit    uncertain;
      bit    stable;
      nonblank  = 1'b0;
      uncertain = 1'b0;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        int line;
        line = at(sector, log_index(slot, copy));
        if (read_cells(line, 1'b1) != '1) nonblank = 1'b1;
        if (line_torn[line] != '0) uncertain = 1'b1;
      end
      if (read_cells(at(sector, log_index(slot, RECORD_COPIES - 1)), 1'b1) != '1)
        view.third_any = 1'b1;
      if (!nonblank) continue;
      view.top = slot;
      if (slot == 0) view.zero = 1'b1;
      if (uncertain) begin
        view.uncertain_any   = 1'b1;
        view.uncertain_above = 1'b1;
        continue;
      end
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        bit single;
        bit double_error;
        int line;
        line = at(sector, log_index(slot, copy));
        decode(line, read_cells(line, 1'b0), data[copy], single, double_error);
        error[copy] = single || double_error;
        fault[copy] = double_error;
      end
      voted  = (data[0] & data[1]) | (data[0] & data[2]) | (data[1] & data[2]);
      stable = 1'b1;
      for (int copy = 0; copy < 2; copy++) begin
        line_t verify_data;
        bit    single;
        bit    double_error;
        int    line;
        line = at(sector, log_index(slot, copy));
        decode(line, read_verify(line), verify_data, single, double_error);
        if (double_error || verify_data != voted) stable = 1'b0;
      end
      if (record_ok(voted)) begin
        record_t fields;
        fields               = record_t'(voted);
        if (view.chosen < 0) view.first_seq = fields.seq;
        view.chosen          = slot;
        view.uncertain_above = 1'b0;
        view.table_          = fields.table_;
        view.seq             = fields.seq;
        view.mode            = (fields.rtype == 4'hB) ? MODE_BCH : MODE_SECDED;
        view.clean           = !error[0] && !error[1] && !error[2] && data[0] == voted &&
                               data[1] == voted && data[2] == voted;
        view.whole           = !fault[0] && !fault[1] && !fault[2] && data[0] == voted &&
                               data[1] == voted && data[2] == voted;
        view.stable          = stable;
        if (view.whole) view.any_whole = 1'b1;
        if (view.stable) view.any_stable = 1'b1;
      end
    end
    return view;
  endfunction

  // Trim area of one sector, voted with the torn cells read both ways. The
  // word counts only when its third copy is not blank at the blank-check code.
  function automatic trim_view_t view_trim(input int sector);
    trim_view_t view;
    bit         found_way [2];
    bit         third_written;
    logic [TRIM_WORD_W-1:0] word_way[2];
    third_written = 1'b0;
    for (int half = 0; half < 2; half++)
    if (read_cells(at(sector, THIRD_LINE + half), 1'b1) != '1) third_written = 1'b1;
    view.written = 1'b0;
    for (int line = 0; line < AREA_LINES; line++)
    if (read_cells(at(sector, TRIM_AREA_LINE + line), 1'b1) != '1) view.written = 1'b1;
    for (int way = 0; way < 2; way++) begin
      logic [TRIM_WORD_W-1:0] words[RECORD_COPIES];
      logic [TRIM_WORD_W-1:0] voted;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        for (int half = 0; half < 2; half++) begin
          int    line;
          line_t data;
          bit    single;
          bit    double_error;
          line = at(sector, TRIM_AREA_LINE + 2 * copy + half);
          decode(line, read_fixed(line, 1'(way)), data, single, double_error);
          if (half == 0) words[copy][TRIM_WORD_W-1:DATA_W] = data;
          else words[copy][DATA_W-1:0] = data;
        end
      end
      voted = (words[0] & words[1]) | (words[0] & words[2]) | (words[1] & words[2]);
      word_way[way]  = voted;
      found_way[way] = voted[255:252] == 4'h5 &&
                       voted[31:0] == crc32_bytes(voted[255:32], WORD_BYTES) &&
                       bench_table_ok(word_table(voted)) && third_written;
    end
    view.exact  = found_way[0] == found_way[1] && (!found_way[0] || word_way[0] == word_way[1]);
    view.found  = found_way[0];
    view.seq    = word_way[0][251:240];
    view.table_ = word_table(word_way[0]);
    return view;
  endfunction

  function automatic bit seq_newer(input logic [SEQ_W-1:0] candidate,
                                   input logic [SEQ_W-1:0] reference);
    logic [SEQ_W-1:0] ahead;
    ahead = candidate - reference;
    return ahead >= 1 && ahead <= 2047;
  endfunction

  function automatic boot_expect_t predict_boot();
    boot_expect_t expect_boot;
    sector_view_t views      [2];
    trim_view_t   trims      [2];
    sector_view_t active_view;
    bit           newer;
    bit           passed;
    bit           pick;
    bit           trim_pick;
    bit           elsewhere;
    bit           allowed;

    for (int sector = 0; sector < 2; sector++) begin
      views[sector] = view_sector(sector);
      trims[sector] = view_trim(sector);
    end

    trim_pick = trims[1].found && (!trims[0].found || seq_newer(trims[1].seq, trims[0].seq));
    expect_boot.trim_exact = trims[0].exact && trims[1].exact;
    expect_boot.trim_found = trims[0].found || trims[1].found;
    expect_boot.trim_table = expect_boot.trim_found ? trims[trim_pick].table_ : '0;

    // A full newer sector without a whole or stable slot and without any
    // copy 2 written is passed over when the other one holds a record.
    newer = views[1].chosen >= 0 &&
            (views[0].chosen < 0 || seq_newer(views[1].seq, views[0].seq) ||
             (views[1].seq == views[0].seq && seq_newer(views[1].first_seq, views[0].first_seq)));
    passed = views[newer].top == LOG_SLOTS - 1 && !views[newer].any_whole &&
             !views[newer].any_stable && !views[newer].third_any && views[!newer].chosen >= 0;
    pick = newer ^ passed;
    active_view = views[pick];

    // an uncertain slot may hold the whole or stable slot that keeps it
    expect_boot.exact           = !views[0].uncertain_above && !views[1].uncertain_above &&
                                  !(passed && views[newer].uncertain_any);
    expect_boot.active          = pick;
    expect_boot.table_          = active_view.table_;
    expect_boot.seq             = active_view.seq;
    expect_boot.mode            = active_view.mode;
    expect_boot.rewrite         = active_view.top >= 0 &&
        (active_view.chosen < 0 || !active_view.clean || active_view.top != active_view.chosen);
    expect_boot.rec_error       = 1'b0;
    expect_boot.next_slot       = active_view.top + 1;
    expect_boot.rewrite_slot    = -1;
    expect_boot.rewrite_compact = 1'b0;
    expect_boot.rewrite_record  = '0;
    expect_boot.rewrite_sector  = pick;
    expect_boot.finish_after    = 1'b0;
    expect_boot.finish_record   = '0;
    expect_boot.passed          = passed;
    // A trim word taken from the other sector finishes its compaction when
    // its erase is allowed. Otherwise a passed-over sector, or a sector with
    // nothing accepted whose slot 0 or untaken trim area is written, is
    // erased first, and a rewrite that compacts needs the erase allowed and
    // skips one number. The erase is allowed when the active sector is
    // blank or holds a whole or stable accepted slot, when the other sector
    // holds no accepted record, or after the boot erased a passed-over one.
    elsewhere = expect_boot.trim_found && trim_pick != pick;
    allowed = active_view.top < 0 || active_view.any_whole || active_view.any_stable ||
              views[!pick].chosen < 0 || passed;
    if (!allowed && active_view.uncertain_any) expect_boot.exact = 1'b0;
    if (!expect_boot.trim_exact) expect_boot.exact = 1'b0;
    expect_boot.clear = passed || (views[!pick].chosen < 0 &&
                        (views[!pick].zero || (trims[!pick].written && !elsewhere)));
    if (elsewhere && allowed) begin
      expect_boot.clear           = 1'b0;
      expect_boot.rewrite         = 1'b1;
      expect_boot.rewrite_record  = make_record(expect_boot.seq + 2'd2, expect_boot.table_,
                                                expect_boot.mode);
      expect_boot.seq             = expect_boot.seq + 2'd2;
      expect_boot.rewrite_compact = 1'b1;
      expect_boot.rewrite_slot    = 0;
      expect_boot.active          = !pick;
      expect_boot.next_slot       = 1;
    end else if (expect_boot.rewrite) begin
      if (active_view.top + 1 >= LOG_SLOTS && !allowed) begin
        expect_boot.rec_error = 1'b1;
      end else if (active_view.top + 1 >= LOG_SLOTS) begin
        expect_boot.rewrite_record  = make_record(expect_boot.seq + 2'd2, expect_boot.table_,
                                                  expect_boot.mode);
        expect_boot.seq             = expect_boot.seq + 2'd2;
        expect_boot.rewrite_compact = 1'b1;
        expect_boot.rewrite_slot    = 0;
        expect_boot.active          = !pick;
        expect_boot.next_slot       = 1;
      end else begin
        expect_boot.rewrite_record = make_record(expect_boot.seq + 1'b1, expect_boot.table_,
                                                 expect_boot.mode);
        expect_boot.seq            = expect_boot.seq + 1'b1;
        expect_boot.rewrite_slot = active_view.top + 1;
        expect_boot.next_slot    = active_view.top + 2;

        // the rewrite leaves a whole record, so the finish follows it
        if (elsewhere) begin
          expect_boot.finish_after  = 1'b1;
          expect_boot.finish_record = make_record(expect_boot.seq + 1'b1, expect_boot.table_,
                                                  expect_boot.mode);
          expect_boot.seq           = expect_boot.seq + 1'b1;
          expect_boot.active        = !pick;
          expect_boot.next_slot     = 1;
        end
      end
    end
    return expect_boot;
  endfunction

  // ---------------------------------------------------------------------------
  // Bench helpers
  // ---------------------------------------------------------------------------
  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic spare_table_t random_table();
    spare_table_t table_out;
    bit           used      [256];
    for (int spare = 0; spare < SPARES; spare++) begin
      int pick;
      pick = $urandom_range(99);
      table_out[spare].lsect = '0;
      if (pick < 40) begin
        table_out[spare].state = SPARE_FREE;
      end else if (pick < 85) begin
        int lsect;
        do lsect = $urandom_range(255); while (used[lsect]);
        used[lsect] = 1'b1;
        table_out[spare].state = (pick < 75) ? SPARE_MAPPED : SPARE_HOME;
        table_out[spare].lsect = LSECT_W'(lsect);
      end else begin
        table_out[spare].state = SPARE_RETIRED;
        table_out[spare].lsect = LSECT_W'($urandom_range(255));
      end
    end
    return table_out;
  endfunction

  function automatic void fill_slots(input int first, input int count, input int first_seq);
    for (int slot = first; slot < first + count; slot++)
    put_slot(slot, make_record(SEQ_W'(first_seq + slot - first), random_table()));
  endfunction

  // table of the record in a line as planted, with torn cells read as 0
  function automatic spare_table_t planted_table(input int line);
    record_t fields;
    fields = record_t'(read_fixed(line, 1'b0));
    return fields.table_;
  endfunction

  // cells of a programmed line of sector 0 left erased, from bit `first` up
  function automatic void leave_erased(input int line, input int count, input int first = 5);
    for (int cell_index = first; cell_index < DATA_W && count > 0; cell_index++) begin
      if (line_prog[line][cell_index]) begin
        line_prog[line][cell_index] = 1'b0;
        count--;
      end
    end
  endfunction

  // drifted cells of a programmed line: programmed data cells that read 1
  function automatic void drift_line(input int line, input int count);
    leave_erased(line, count, 60);
  endfunction

  function automatic void blank_line(input int line);
    line_target[line] = '1;
    line_prog[line]   = '0;
    line_torn[line]   = '0;
    line_weak[line]   = '0;
  endfunction

  // programmed data cells of a line left weak, from bit `first` up
  function automatic void weaken(input int line, input int count, input int first = 5);
    for (int cell_index = first; cell_index < DATA_W && count > 0; cell_index++) begin
      if (line_prog[line][cell_index] && !line_weak[line][cell_index]) begin
        line_weak[line][cell_index] = 1'b1;
        count--;
      end
    end
  endfunction

  task automatic reset_dut(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_ready(input string name);
    int waited;
    waited = 0;
    while (!rec_regs.ready && waited < BOOT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!rec_regs.ready)
      fail($sformatf("%s: boot did not reach ready in %0d cycles", name, BOOT_LIMIT));
  endtask

  function automatic void check_cam(input string name, input spare_table_t table_in);
    for (int spare = 0; spare < SPARES; spare++) begin
      bit mapped;
      mapped = table_in[spare].state inside {SPARE_MAPPED, SPARE_HOME};
      if (active_valid[spare] != mapped || (mapped && active_lsect[spare] != table_in[spare].lsect))
        fail($sformatf(
             "%s: CAM entry %0d is %0b/%0d, expected %0b/%0d",
             name,
             spare,
             active_valid[spare],
             active_lsect[spare],
             mapped,
             table_in[spare].lsect
             ));
    end
  endfunction

  function automatic void check_record_at(input string name, input int index, input int sector,
                                          input int slot, input line_t record);
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      pe_log_t entry;
      entry = pe_log[index+copy];
      if (entry.op != PE_PROG || int'(entry.addr.psect) != PSECT_INFO_BASE + sector ||
          int'(entry.addr.line) != log_index(slot, copy))
        fail($sformatf(
             "%s: copy %0d written to psect %0d line %0d, expected %0d line %0d",
             name,
             copy,
             entry.addr.psect,
             entry.addr.line,
             PSECT_INFO_BASE + sector,
             log_index(
                 slot, copy
             )
             ));
      if (entry.data != record)
        fail($sformatf("%s: copy %0d data %h, expected %h", name, copy, entry.data, record));
    end
  endfunction

  function automatic void check_record_writes(input string name, input int first_log,
                                              input int slot, input line_t record);
    if (pe_log.size() - first_log != RECORD_COPIES) begin
      fail($sformatf(
           "%s: %0d program commands, expected %0d", name, pe_log.size() - first_log, RECORD_COPIES
           ));
      return;
    end
    check_record_at(name, first_log, expect_sector, slot, record);
  endfunction

  // erase of the new sector, its trim area when a table is in use, then the
  // record in slot 0
  function automatic void check_compaction(input string name, input int first_log,
                                           input int sector, input line_t record,
                                           input bit trim_valid, input trim_table_t trim_table);
    logic [TRIM_WORD_W-1:0] word;
    int                     count;
    int                     index;
    record_t                fields;
    fields = record_t'(record);
    count  = 1 + (trim_valid ? AREA_LINES : 0) + RECORD_COPIES;
    if (pe_log.size() - first_log != count) begin
      fail($sformatf(
           "%s: %0d commands in the compaction, expected %0d", name, pe_log.size() - first_log, count
           ));
      return;
    end
    if (pe_log[first_log].op != PE_ERASE || int'(pe_log[first_log].addr.psect) !=
        PSECT_INFO_BASE + sector)
      fail($sformatf("%s: first command is not an erase of psect %0d", name,
                     PSECT_INFO_BASE + sector));
    index = first_log + 1;
    if (trim_valid) begin
      word = make_trim_word(fields.seq, trim_table);
      for (int line = 0; line < AREA_LINES; line++) begin
        pe_log_t entry;
        entry = pe_log[index+line];
        if (entry.op != PE_PROG || int'(entry.addr.psect) != PSECT_INFO_BASE + sector ||
            int'(entry.addr.line) != TRIM_AREA_LINE + line)
          fail($sformatf("%s: trim line %0d at psect %0d line %0d", name, line, entry.addr.psect,
                         entry.addr.line));
        if (entry.data != (line % 2 == 0 ? word[TRIM_WORD_W-1:DATA_W] : word[DATA_W-1:0]))
          fail($sformatf("%s: trim line %0d data %h", name, line, entry.data));
      end
      index += AREA_LINES;
    end
    check_record_at(name, index, sector, 0, record);
  endfunction

  // Boot and compare against the model. Returns the table the store chose.
  task automatic boot_and_check(input string name, output spare_table_t table_out);
    boot_expect_t expect_boot;
    int           first_log;
    bit           use_valid;
    trim_table_t  use_table;
    expect_boot = predict_boot();
    first_log   = pe_log.size();
    reset_dut(3);
    wait_ready(name);
    table_out = rec_regs.table_;
    check_cam(name, rec_regs.table_);
    if (expect_boot.trim_exact) begin
      if (load_found_seen != expect_boot.trim_found)
        fail($sformatf("%s: trim found %0b, expected %0b", name, load_found_seen,
                       expect_boot.trim_found));
      if (load_table_seen != expect_boot.trim_table)
        fail($sformatf("%s: trim table %h, expected %h", name, load_table_seen,
                       expect_boot.trim_table));
    end

    // both issuers see one REC_MODE, with STORE set to the mode in use
    if (rec_regs.mode_store != rec_regs.mode_use)
      fail($sformatf("%s: REC_MODE.STORE %0d differs from USE %0d after the boot", name,
                     rec_regs.mode_store, rec_regs.mode_use));
    if (rec_repair.mode_use != rec_regs.mode_use || rec_repair.mode_store != rec_regs.mode_store)
      fail($sformatf("%s: the two issuers see different modes", name));
    expect_store = expect_boot.exact ? expect_boot.mode : rec_regs.mode_use;

    if (!expect_boot.exact) return;
    if (rec_regs.mode_use != expect_boot.mode)
      fail($sformatf("%s: mode %0d, expected %0d", name, rec_regs.mode_use, expect_boot.mode));
    use_valid = use_forced ? forced_valid : expect_boot.trim_found;
    use_table = use_forced ? forced_table : expect_boot.trim_table;
    if (rec_regs.active != expect_boot.active)
      fail($sformatf("%s: active %0b, expected %0b", name, rec_regs.active, expect_boot.active));
    if (rec_regs.table_ != expect_boot.table_)
      fail($sformatf("%s: table %h, expected %h", name, rec_regs.table_, expect_boot.table_));
    if (rec_regs.seq != expect_boot.seq)
      fail($sformatf("%s: seq %0d, expected %0d", name, rec_regs.seq, expect_boot.seq));
    if (int'(rec_regs.next_slot) != expect_boot.next_slot)
      fail($sformatf(
           "%s: next slot %0d, expected %0d", name, rec_regs.next_slot, expect_boot.next_slot));
    if (rec_regs.boot_rewrite != expect_boot.rewrite)
      fail($sformatf(
           "%s: boot rewrite %0b, expected %0b", name, rec_regs.boot_rewrite, expect_boot.rewrite));
    if (rec_regs.rec_error != expect_boot.rec_error)
      fail($sformatf(
           "%s: record error %0b, expected %0b", name, rec_regs.rec_error, expect_boot.rec_error));
    if (expect_boot.clear) begin
      if (pe_log.size() == first_log || pe_log[first_log].op != PE_ERASE ||
          int'(pe_log[first_log].addr.psect) != PSECT_INFO_BASE + !expect_boot.rewrite_sector)
        fail($sformatf("%s: the other sector was not cleared", name));
      first_log++;
    end
    if (expect_boot.rewrite_compact)
      check_compaction(name, first_log, expect_boot.active, expect_boot.rewrite_record, use_valid,
                       use_table);
    else if (expect_boot.finish_after) begin
      check_record_at(name, first_log, expect_boot.rewrite_sector, expect_boot.rewrite_slot,
                      expect_boot.rewrite_record);
      check_compaction(name, first_log + RECORD_COPIES, expect_boot.active,
                       expect_boot.finish_record, use_valid, use_table);
    end else if (expect_boot.rewrite_slot >= 0) begin
      if (pe_log.size() - first_log != RECORD_COPIES)
        fail($sformatf("%s: %0d program commands in the rewrite", name, pe_log.size() - first_log));
      else
        check_record_at(name, first_log, expect_boot.active, expect_boot.rewrite_slot,
                        expect_boot.rewrite_record);
    end else if (pe_log.size() != first_log)
      fail($sformatf("%s: %0d unexpected program commands", name, pe_log.size() - first_log));
    if (rec_regs.busy || rec_repair.busy || !rec_repair.ready)
      fail($sformatf(
           "%s: state after boot busy=%0b ready=%0b", name, rec_regs.busy, rec_repair.ready));
    expect_sector = rec_regs.active;
  endtask

  // Issue one record write and wait for its done. A power cut ends the wait.
  task automatic write_command(input bit from_repair, input bit store, input spare_table_t table_in,
                               output bit committed, output bit error_flag);
    int waited;
    @(negedge clk);
    if (from_repair) begin
      rec_repair.cmd_valid = 1'b1;
      rec_repair.cmd_table = table_in;
    end else begin
      rec_regs.cmd_valid = 1'b1;
      rec_regs.cmd_store = store;
      rec_regs.cmd_table = table_in;
    end
    waited = 0;
    while (!(from_repair ? rec_repair.cmd_ready : rec_regs.cmd_ready) && waited < WRITE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    rec_repair.cmd_valid = 1'b0;
    rec_regs.cmd_valid = 1'b0;
    rec_regs.cmd_store = 1'b0;
    waited = 0;
    committed = 1'b0;
    error_flag = 1'b0;
    while (waited < WRITE_LIMIT && !power_cut) begin
      if (from_repair ? rec_repair.done : rec_regs.done) begin
        committed  = from_repair ? rec_repair.committed : rec_regs.committed;
        error_flag = from_repair ? rec_repair.error : rec_regs.error;
        return;
      end
      @(negedge clk);
      waited++;
    end
    if (!power_cut) fail("record write did not finish");
  endtask

  task automatic write_record(input bit from_repair, input spare_table_t table_in,
                              output bit committed, output bit error_flag);
    write_command(from_repair, 1'b0, table_in, committed, error_flag);
  endtask

  // Expected state after a committed write of table_in
  task automatic check_after_write(input string name, input int first_log, input int slot,
                                   input logic [SEQ_W-1:0] seq, input spare_table_t table_in);
    line_t record;
    record = make_record(seq, table_in, expect_store);
    check_record_writes(name, first_log, slot, record);
    @(negedge clk);
    if (rec_regs.table_ != table_in) fail($sformatf("%s: table not updated", name));
    if (rec_regs.seq != seq) fail($sformatf("%s: seq %0d, expected %0d", name, rec_regs.seq, seq));
    if (int'(rec_regs.next_slot) != slot + 1)
      fail($sformatf("%s: next slot %0d, expected %0d", name, rec_regs.next_slot, slot + 1));
    if (rec_regs.active != 1'(expect_sector)) fail($sformatf("%s: active sector moved", name));
    check_cam(name, table_in);
  endtask

  // Expected state after a committed write that compacted into the other sector
  task automatic check_after_compaction(input string name, input int first_log,
                                        input logic [SEQ_W-1:0] seq, input spare_table_t table_in,
                                        input bit trim_valid, input trim_table_t trim_table);
    check_compaction(name, first_log, !expect_sector, make_record(seq, table_in, expect_store),
                     trim_valid, trim_table);
    @(negedge clk);
    expect_sector = !expect_sector;
    if (rec_regs.active != 1'(expect_sector))
      fail($sformatf("%s: active %0b, expected %0b", name, rec_regs.active, expect_sector));
    if (rec_regs.table_ != table_in) fail($sformatf("%s: table not updated", name));
    if (rec_regs.seq != seq) fail($sformatf("%s: seq %0d, expected %0d", name, rec_regs.seq, seq));
    if (int'(rec_regs.next_slot) != 1)
      fail($sformatf("%s: next slot %0d, expected 1", name, rec_regs.next_slot));
    check_cam(name, table_in);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_no_records();
    spare_table_t chosen;
    erase_log();
    boot_and_check("no records", chosen);
    if (chosen != '0) fail("no records: table not empty");
  endtask

  task automatic case_many_slots();
    spare_table_t             chosen;
    spare_table_t             table_in;
    int                       count;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    logic         [SEQ_W-1:0] seq;
    erase_log();
    count = 5 + $urandom_range(35);
    fill_slots(0, count, $urandom_range(1000));
    boot_and_check("many slots", chosen);

    table_in  = random_table();
    first_log = pe_log.size();
    seq       = rec_regs.seq + 1'b1;
    write_record(1'b0, table_in, committed, error_flag);
    if (!committed || error_flag) fail("many slots: write not committed");
    check_after_write("many slots write", first_log, count, seq, table_in);
    boot_and_check("many slots reboot", chosen);
    if (chosen != table_in) fail("many slots: reboot lost the written table");
  endtask

  // highest accepted slot wins over a higher sequence number in a lower slot
  task automatic case_highest_slot_wins();
    spare_table_t chosen;
    spare_table_t upper;
    erase_log();
    upper = random_table();
    put_slot(0, make_record(SEQ_W'(4000), random_table()));
    put_slot(1, make_record(SEQ_W'(4095), random_table()));
    put_slot(2, make_record(SEQ_W'(3), upper));
    boot_and_check("highest slot wins", chosen);
    if (chosen != upper) fail("highest slot wins: lower slot chosen");
  endtask

  // non-blank slots without an accepted record, and rejected slots above
  task automatic case_rejected_slots();
    spare_table_t chosen;
    line_t        garbage;
    line_t        bad_table;
    record_t      fields;

    erase_log();
    garbage = {$urandom, $urandom, $urandom, $urandom};
    put_slot(0, garbage);
    boot_and_check("only a rejected slot", chosen);
    if (chosen != '0 || rec_regs.seq != SEQ_W'(1)) fail("only a rejected slot: not an empty seq 1");

    erase_log();
    fill_slots(0, 3, 10);
    put_slot(3, garbage);
    boot_and_check("rejected slot above", chosen);

    // a sane CRC on a table with a duplicate mapping is still rejected
    erase_log();
    fill_slots(0, 2, 20);
    fields = record_t'(make_record(SEQ_W'(22), '0));
    fields.table_[1].state = SPARE_MAPPED;
    fields.table_[1].lsect = 8'd7;
    fields.table_[5].state = SPARE_MAPPED;
    fields.table_[5].lsect = 8'd7;
    bad_table = make_record(fields.seq, fields.table_);
    put_slot(2, bad_table);
    boot_and_check("duplicate mapping", chosen);

    erase_log();
    fill_slots(0, 2, 30);
    fields = record_t'(make_record(SEQ_W'(32), '0));
    fields.table_[3].state = SPARE_HOME;
    fields.table_[3].lsect = 8'd40;
    fields.table_[6].state = SPARE_MAPPED;
    fields.table_[6].lsect = 8'd40;
    put_slot(2, make_record(fields.seq, fields.table_));
    boot_and_check("home and mapped spares of one sector", chosen);
  endtask

  task automatic case_bit_errors();
    spare_table_t chosen;
    int           count;
    int           copy;
    int           cell_index;
    int           other;
    int           line;

    // one error in a copy of the top slot
    for (int trial = 0; trial < 4; trial++) begin
      erase_log();
      count = 2 + $urandom_range(10);
      fill_slots(0, count, $urandom_range(3000));
      copy = $urandom_range(2);
      cell_index = $urandom_range(CODE_W - 1);
      line = log_index(count - 1, copy);
      line_prog[line][cell_index] = ~line_prog[line][cell_index];
      boot_and_check($sformatf("one bit error %0d", trial), chosen);
    end

    // one error in a lower slot leaves the top slot clean
    erase_log();
    fill_slots(0, 6, 100);
    line = log_index(2, 1);
    line_prog[line][17] = ~line_prog[line][17];
    boot_and_check("one bit error below", chosen);

    // two errors in one copy, outvoted
    for (int trial = 0; trial < 3; trial++) begin
      erase_log();
      count = 2 + $urandom_range(10);
      fill_slots(0, count, $urandom_range(3000));
      copy = $urandom_range(2);
      cell_index = $urandom_range(DATA_W - 1);
      other = (cell_index + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      line = log_index(count - 1, copy);
      line_prog[line][cell_index] = ~line_prog[line][cell_index];
      line_prog[line][other] = ~line_prog[line][other];
      boot_and_check($sformatf("two bit errors %0d", trial), chosen);
    end

    // the same two errors in two copies win the vote and fail the CRC
    erase_log();
    count = 4;
    fill_slots(0, count, 500);
    for (copy = 0; copy < 2; copy++) begin
      line = log_index(count - 1, copy);
      line_prog[line][40] = ~line_prog[line][40];
      line_prog[line][90] = ~line_prog[line][90];
    end
    boot_and_check("two bit errors in two copies", chosen);
  endtask

  // one programmed check cell makes a slot non-blank
  task automatic case_check_cell_only();
    spare_table_t chosen;
    erase_log();
    fill_slots(0, 3, 90);
    line_prog[log_index(3, 2)][DATA_W+4] = 1'b1;
    boot_and_check("check cell only", chosen);
  endtask

  // a torn slot below later records never changes the outcome
  task automatic case_torn_slot_below();
    spare_table_t chosen;
    spare_table_t first_choice;
    int           line;
    erase_log();
    fill_slots(0, 1, 50);
    line = log_index(1, 0);
    line_torn[line][3] = 1'b1;
    line_torn[line][77] = 1'b1;
    fill_slots(2, 2, 51);
    for (int boot = 0; boot < 4; boot++) begin
      boot_and_check($sformatf("torn slot below, boot %0d", boot), chosen);
      if (boot == 0) first_choice = chosen;
      else if (chosen != first_choice) fail("torn slot below: mapping changed between boots");
    end
  endtask

  // power loss while copy `tear_copy` is programmed, then several boots
  task automatic case_torn_write(input int tear_copy, input int trial);
    spare_table_t             chosen;
    spare_table_t             old_table;
    spare_table_t             new_table;
    spare_table_t             first_choice;
    logic         [SEQ_W-1:0] old_seq;
    logic         [SEQ_W-1:0] base_seq;
    logic         [SEQ_W-1:0] resolved_seq;
    bit                       resolved;
    int                       count;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = $sformatf("torn copy %0d trial %0d", tear_copy, trial);
    erase_log();
    count = 1 + $urandom_range(20);
    fill_slots(0, count, $urandom_range(3000));
    boot_and_check({name, " setup"}, old_table);
    old_seq   = rec_regs.seq;
    new_table = random_table();
    tear_at   = pe_count + tear_copy;
    write_record(1'($urandom_range(1)), new_table, committed, error_flag);
    tear_at = -1;
    if (!power_cut) fail({name, ": the write finished without the power cut"});
    if (committed) fail({name, ": committed before the cut"});

    // A torn third copy can read clean, so its rewrite may come on a later
    // boot. The mapping must never change and the rewrite happens once.
    resolved = 1'b0;
    for (int boot = 0; boot < 4; boot++) begin
      boot_and_check($sformatf("%s boot %0d", name, boot), chosen);
      base_seq = (chosen == new_table) ? old_seq + 1'b1 : old_seq;
      if (boot == 0) begin
        first_choice = chosen;
        $display("%s: resolved to the %s mapping", name, chosen == new_table ? "new" : "old");
        if (chosen != old_table && chosen != new_table)
          fail({name, ": mapping is neither the old nor the new one"});
        if (tear_copy == 0 && chosen != old_table) fail({name, ": torn first copy took effect"});
        if (tear_copy == 2 && chosen != new_table) fail({name, ": two good copies were lost"});
        if (tear_copy != 2 && !rec_regs.boot_rewrite) fail({name, ": torn slot not rewritten"});
      end else if (chosen != first_choice) begin
        fail({name, ": mapping changed after the first boot"});
      end
      if (resolved) begin
        if (rec_regs.boot_rewrite) fail({name, ": rewrite repeated on a later boot"});
        if (rec_regs.seq != resolved_seq) fail({name, ": sequence changed after the rewrite"});
      end else if (rec_regs.boot_rewrite) begin
        resolved     = 1'b1;
        resolved_seq = base_seq + 1'b1;
        if (rec_regs.seq != resolved_seq) fail({name, ": rewrite sequence"});
      end else if (rec_regs.seq != base_seq) begin
        fail({name, ": sequence without a rewrite"});
      end
    end
  endtask

  // Full sector whose newest record has one drifted cell in one copy. The
  // record is whole, so the boot rewrite compacts without a record error.
  task automatic case_full_drift(input int drift_copy);
    spare_table_t chosen;
    spare_table_t old_table;
    spare_table_t new_table;
    string        name;
    int           line;
    int           drift_cell;
    bit           committed;
    bit           error_flag;

    name = $sformatf("full sector drift in copy %0d", drift_copy);
    erase_log();
    fill_slots(0, LOG_SLOTS, 1 + $urandom_range(3000));
    line = at(0, log_index(LOG_SLOTS - 1, drift_copy));
    drift_cell = $urandom_range(CODE_W - 1);
    while (!line_prog[line][drift_cell]) drift_cell = (drift_cell + 1) % CODE_W;
    line_prog[line][drift_cell] = 1'b0;

    boot_and_check(name, old_table);
    if (rec_regs.rec_error) fail({name, ": record error"});
    if (!rec_regs.active) fail({name, ": not compacted"});
    boot_and_check({name, " second boot"}, chosen);
    if (chosen != old_table) fail({name, ": mapping changed"});
    if (rec_regs.boot_rewrite) fail({name, ": rewritten again"});

    new_table = random_table();
    write_record(1'b0, new_table, committed, error_flag);
    if (!committed || error_flag) fail({name, ": record write after the compaction failed"});
    boot_and_check({name, " after a write"}, chosen);
    if (chosen != new_table) fail({name, ": new record lost"});
  endtask

  // Full sector whose newest record was cut in one copy. The boot takes the
  // old or the new mapping and compacts, because the whole records below the
  // cut slot stay accepted on every boot, so no boot ends with the record
  // error. With change_mode the record carries BCH over a SECDED log, and the
  // mode of every boot must follow its mapping.
  task automatic case_full_torn(input int tear_copy, input int trial,
                                input bit change_mode = 1'b0);
    spare_table_t             chosen;
    spare_table_t             old_table;
    spare_table_t             new_table;
    spare_table_t             final_table;
    logic         [SEQ_W-1:0] old_seq;
    logic         [SEQ_W-1:0] base_seq;
    bit                       compacted;
    bit                       committed;
    bit                       error_flag;
    string                    name;
    string                    outcomes;

    name = $sformatf("full sector torn copy %0d trial %0d%s", tear_copy, trial,
                     change_mode ? " changing the mode" : "");
    erase_log();
    fill_slots(0, LOG_SLOTS - 1, 1 + $urandom_range(3000));
    boot_and_check({name, " setup"}, old_table);
    if (change_mode) write_mode(MODE_BCH);
    old_seq   = rec_regs.seq;
    new_table = random_table();
    tear_at   = pe_count + tear_copy;
    write_record(1'b0, new_table, committed, error_flag);
    tear_at = -1;
    if (!power_cut) fail({name, ": the write finished without the power cut"});

    compacted = 1'b0;
    outcomes  = "";
    for (int boot = 0; boot < 4; boot++) begin
      boot_and_check($sformatf("%s boot %0d", name, boot), chosen);
      if (chosen != old_table && chosen != new_table)
        fail({name, ": mapping is neither the old nor the new one"});
      if (tear_copy == 0 && chosen != old_table) fail({name, ": torn first copy took effect"});
      if (tear_copy == 2 && chosen != new_table) fail({name, ": two good copies were lost"});
      if (rec_regs.mode_use != (change_mode && chosen == new_table ? MODE_BCH : MODE_SECDED))
        fail($sformatf("%s boot %0d: mode %0d does not follow the mapping", name, boot,
                       rec_regs.mode_use));
      if (compacted) begin
        if (chosen != final_table) fail({name, ": mapping changed after the compaction"});
        if (rec_regs.boot_rewrite || rec_regs.rec_error || !rec_regs.active)
          fail({name, ": compacted log not final"});
      end else if (!rec_regs.boot_rewrite && !rec_regs.rec_error) begin
        // the torn copy read clean, so the full sector stays as it is
        if (rec_regs.active || chosen != new_table || rec_regs.seq != old_seq + 1'b1)
          fail({name, ": clean read of the torn record changed the log"});
        outcomes = {outcomes, " kept"};
      end else if (rec_regs.rec_error) begin
        fail({name, ": record error with whole records in the active sector"});
        outcomes = {outcomes, " error"};
      end else begin
        base_seq = (chosen == new_table) ? old_seq + 1'b1 : old_seq;
        if (!rec_regs.active || rec_regs.seq != base_seq + 2'd2)
          fail($sformatf("%s: compaction expected, active %0b seq %0d", name, rec_regs.active,
                         rec_regs.seq));
        compacted   = 1'b1;
        final_table = chosen;
        outcomes    = {outcomes, chosen == new_table ? " new" : " old"};
      end
    end
    $display("%s: boots%s", name, outcomes);
  endtask

  // Full sector whose newest record in slot 63 lost cells of one copy to a
  // reset, built cell by cell so that every boot reads it alike. Slots 0 to 62
  // hold whole records with rising numbers. In copy 2 four cells that should
  // be 0 are left erased (uncorrectable), and in copy 1 one cell (corrected,
  // the vote accepts) or two cells (the vote rejects) with copy 2 blank. The
  // boot takes the new, new or old mapping and compacts it into sector 265
  // with the chosen number plus two, without the record error.
  task automatic case_full_newest(input int variant);
    spare_table_t             chosen;
    spare_table_t             old_table;
    spare_table_t             new_table;
    spare_table_t             expected;
    spare_table_t             table_in;
    logic         [SEQ_W-1:0] first_seq;
    logic         [SEQ_W-1:0] expected_seq;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = $sformatf("full sector newest %s", variant == 0 ? "copy 2 cut" :
                     variant == 1 ? "copy 1 cut, accepted" : "copy 1 cut, rejected");
    erase_log();
    first_seq = SEQ_W'(1 + $urandom_range(3000));
    fill_slots(0, LOG_SLOTS - 1, int'(first_seq));
    old_table = planted_table(log_index(LOG_SLOTS - 2, 0));
    do new_table = random_table(); while (new_table == old_table);
    put_slot(LOG_SLOTS - 1, make_record(first_seq + SEQ_W'(LOG_SLOTS - 1), new_table));
    if (variant == 0) begin
      leave_erased(log_index(LOG_SLOTS - 1, 2), 4);
    end else begin
      leave_erased(log_index(LOG_SLOTS - 1, 1), variant);
      blank_line(log_index(LOG_SLOTS - 1, 2));
    end
    expected     = (variant == 2) ? old_table : new_table;
    expected_seq = first_seq + SEQ_W'(LOG_SLOTS - ((variant == 2) ? 2 : 1)) + 2'd2;

    boot_and_check(name, chosen);
    if (chosen != expected || rec_regs.rec_error || rec_regs.active != 1'b1 ||
        rec_regs.seq != expected_seq || int'(rec_regs.next_slot) != 1)
      fail($sformatf("%s: table %s, error %0b, active %0b, seq %0d, next slot %0d", name,
                     chosen == expected ? "as expected" : "wrong", rec_regs.rec_error,
                     rec_regs.active, rec_regs.seq, rec_regs.next_slot));

    // the bank writes records again, and later boots keep them
    boot_and_check({name, " second boot"}, chosen);
    if (chosen != expected || rec_regs.boot_rewrite || rec_regs.rec_error)
      fail({name, ": second boot did not keep the compacted record"});
    table_in  = random_table();
    first_log = pe_log.size();
    write_record(1'b1, table_in, committed, error_flag);
    if (!committed || error_flag) fail({name, ": record write after the boot failed"});
    else check_after_write({name, " write"}, first_log, 1, expected_seq + 1'b1, table_in);
    first_log = pe_log.size();
    write_command(1'b0, 1'b1, '0, committed, error_flag);
    if (!committed || error_flag) fail({name, ": store after the boot failed"});
    else check_after_compaction({name, " store"}, first_log, expected_seq + 2'd2, table_in, 1'b0,
                                '0);
    boot_and_check({name, " after the store"}, chosen);
    if (chosen != table_in) fail({name, ": stored table lost"});
  endtask

  // Full sector in which no slot is whole, with the newest record in slot 63
  // and sector 265 holding no accepted record. Variant 0 leaves copy 2 of
  // every slot blank and copies 0 and 1 complete, so every slot is stable.
  // Variants 1 to 3 leave copy 2 of slots 0 to 62 blank and two weak cells
  // in their copy 1, so none of them is stable. Slot 63 of variant 1 has a
  // cut copy 2 and one drifted cell in copy 0 (stable), slot 63 of variant 2
  // the same with two drifted cells (not stable), and variant 3 is variant 2
  // with a rejected record in slot 0 of 265. The other sector holds nothing
  // to fall back on, so every variant compacts with the number of slot 63
  // plus two, variant 3 after the clear of 265.
  task automatic case_full_unwhole(input int variant);
    spare_table_t             chosen;
    spare_table_t             table_in;
    spare_table_t             newest;
    sector_view_t             view;
    logic         [SEQ_W-1:0] first_seq;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = $sformatf("full sector without a whole slot, %s",
                     variant == 0 ? "every slot stable" :
                     variant == 1 ? "newest copy 2 cut, copy 0 drifted" :
                     variant == 2 ? "newest copy 2 cut, copy 0 drifted twice" :
                                    "no stable slot, rejected slot in 265");
    erase_log();
    first_seq = SEQ_W'(1 + $urandom_range(3000));
    fill_slots(0, LOG_SLOTS, int'(first_seq));
    newest = planted_table(log_index(LOG_SLOTS - 1, 0));
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      if (slot == LOG_SLOTS - 1 && variant != 0) leave_erased(log_index(slot, 2), 4);
      else blank_line(log_index(slot, 2));
      if (slot < LOG_SLOTS - 1 && variant != 0) weaken(log_index(slot, 1), 2);
    end
    if (variant != 0) drift_line(log_index(LOG_SLOTS - 1, 0), (variant == 1) ? 1 : 2);
    if (variant == 3) put_slot_in(1, 0, {$urandom, $urandom, $urandom, $urandom});

    view = view_sector(0);
    if (view.chosen != LOG_SLOTS - 1 || view.any_whole || view.any_stable != (variant <= 1) ||
        view.stable != (variant <= 1))
      fail($sformatf("%s: 264 planted with stable %0b, any stable %0b", name, view.stable,
                     view.any_stable));

    first_log = pe_log.size();
    boot_and_check(name, chosen);
    if (chosen != newest || rec_regs.rec_error || rec_regs.active != 1'b1 ||
        rec_regs.seq != first_seq + SEQ_W'(LOG_SLOTS - 1) + 2'd2 || !rec_regs.boot_rewrite)
      fail({name, ": newest record not compacted into 265 with its number plus two"});
    if (pe_log.size() == first_log || pe_log[first_log].op != PE_ERASE ||
        int'(pe_log[first_log].addr.psect) != PSECT_INFO_BASE + 1 ||
        (variant == 3 && (pe_log.size() < first_log + 2 || pe_log[first_log+1].op != PE_ERASE)))
      fail({name, ": boot did not start with the erase of 265"});

    table_in = random_table();
    write_record(1'b0, table_in, committed, error_flag);
    if (!committed || error_flag) fail({name, ": record write after the compaction failed"});
    boot_and_check({name, " after a write"}, chosen);
    if (chosen != table_in) fail({name, ": new record lost"});
  endtask

  // ---------------------------------------------------------------------------
  // Cut compaction under boot rewrites, lower stable slot, residual error
  // ---------------------------------------------------------------------------
  // Sector 264 full of whole records, with its newest record N in slot 63.
  // Sector 265 holds what a compaction cut before copy 2 of record N + 1 in
  // slot 0 leaves, followed by 63 boot rewrites of that record (N + 2), each
  // cut in copy 1 with about half of its 0-cells still erased. No copy 2 of
  // 265 is written. With torn, copy 1 of slot 0 was cut late in its pulse,
  // with two to six cells that read right at nominal but not at the
  // program-verify code. With trim_cut the cut compaction had written the
  // trim area of 265 in full, with a newer word than that of 264.
  function automatic void build_cut_compaction(input bit torn, input bit trim_cut,
                                               output logic [SEQ_W-1:0] newest_seq,
                                               output spare_table_t newest,
                                               output spare_table_t moved);
    int line;
    erase_log();
    newest_seq = SEQ_W'(1 + $urandom_range(3000));
    fill_slots(0, LOG_SLOTS, int'(newest_seq) - (LOG_SLOTS - 1));
    newest = planted_table(log_index(LOG_SLOTS - 1, 0));
    do moved = random_table(); while (moved == newest);
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      line_t record;
      record = make_record(newest_seq + ((slot == 0) ? SEQ_W'(1) : SEQ_W'(2)), moved);
      put_line(at(1, log_index(slot, 0)), record);
      put_line(at(1, log_index(slot, 1)), record);
      if (slot != 0) begin
        line = at(1, log_index(slot, 1));
        leave_erased(line, $countones(line_prog[line][DATA_W-1:0]) / 2, 0);
      end
    end
    if (torn) weaken(at(1, log_index(0, 1)), 2 + $urandom_range(4));
    if (trim_cut) begin
      put_trim(0, make_trim_word(newest_seq, trim_vectors_good[0]));
      put_trim(1, make_trim_word(newest_seq + 1'b1, trim_vectors_good[1]));
    end
  endfunction

  // With copies 0 and 1 of slot 0 complete, slot 0 of 265 is stable, so the
  // boot compacts record N + 1 back into 264 with the number N + 3, after the
  // trim area when the table came from 265. With copy 1 torn, no slot of 265
  // is stable and the boot passes 265 over: 264 becomes active with record N
  // and 265 is erased before the bank is ready, by the clear or, when the
  // trim table came from 265, by the compaction that finishes the cut one.
  // The bank then writes records again and the next boot keeps them.
  task automatic case_cut_compaction(input bit torn, input bit trim_cut);
    spare_table_t             chosen;
    spare_table_t             newest;
    spare_table_t             moved;
    spare_table_t             expected;
    spare_table_t             table_in;
    sector_view_t             view;
    logic         [SEQ_W-1:0] newest_seq;
    logic         [SEQ_W-1:0] expected_seq;
    int                       expected_sector;
    int                       expected_next;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = $sformatf("cut compaction under boot rewrites, %s%s",
                     torn ? "copy 1 torn" : "copies 0 and 1 complete",
                     trim_cut ? ", trim word taken" : "");
    build_cut_compaction(torn, trim_cut, newest_seq, newest, moved);
    if (predict_boot().passed != torn)
      fail($sformatf("%s: the bench model %s 265 over", name, torn ? "does not pass" : "passes"));

    // the planted logs as the bench model reads them
    view = view_sector(1);
    if (view.top != LOG_SLOTS - 1 || view.chosen != 0 || view.seq != newest_seq + 1'b1 ||
        view.any_whole || view.any_stable == torn || view.third_any || view.uncertain_any)
      fail($sformatf("%s: 265 planted as top %0d chosen %0d seq %0d stable %0b", name, view.top,
                     view.chosen, view.seq, view.any_stable));
    view = view_sector(0);
    if (view.chosen != LOG_SLOTS - 1 || view.seq != newest_seq || !view.clean)
      fail({name, ": 264 not planted as a full log of clean records"});

    if (!torn) begin
      expected        = moved;
      expected_seq    = newest_seq + 2'd3;
      expected_sector = 0;
      expected_next   = 1;
    end else if (!trim_cut) begin
      expected        = newest;
      expected_seq    = newest_seq;
      expected_sector = 0;
      expected_next   = LOG_SLOTS;
    end else begin
      expected        = newest;
      expected_seq    = newest_seq + 2'd2;
      expected_sector = 1;
      expected_next   = 1;
    end

    first_log = pe_log.size();
    boot_and_check(name, chosen);
    if (chosen != expected || rec_regs.rec_error || int'(rec_regs.active) != expected_sector ||
        rec_regs.seq != expected_seq || int'(rec_regs.next_slot) != expected_next ||
        rec_regs.boot_rewrite != (!torn || trim_cut))
      fail($sformatf("%s: table %s, error %0b, active %0b, seq %0d, rewrite %0b, next slot %0d",
                     name, chosen == expected ? "as expected" : "wrong", rec_regs.rec_error,
                     rec_regs.active, rec_regs.seq, rec_regs.boot_rewrite, rec_regs.next_slot));
    if (trim_cut && load_table_seen != trim_vectors_good[1])
      fail({name, ": trim table of 265 not taken"});
    if (pe_log.size() == first_log || pe_log[first_log].op != PE_ERASE ||
        int'(pe_log[first_log].addr.psect) != PSECT_INFO_BASE + (torn ? 1 : 0))
      fail($sformatf("%s: the boot did not start with the erase of %0d", name, torn ? 265 : 264));
    if (torn && !trim_cut) begin
      if (pe_log.size() != first_log + 1) fail({name, ": commands after the clear of 265"});
      if (view_sector(1).top >= 0) fail({name, ": 265 not blank after the boot"});
    end

    // the bank writes records again
    table_in  = random_table();
    first_log = pe_log.size();
    write_record(1'b1, table_in, committed, error_flag);
    if (!committed || error_flag) fail({name, ": record write after the boot failed"});
    else if (torn && !trim_cut)
      check_after_compaction({name, " write"}, first_log, expected_seq + 1'b1, table_in, 1'b0, '0);
    else check_after_write({name, " write"}, first_log, 1, expected_seq + 1'b1, table_in);
    boot_and_check({name, " after the write"}, chosen);
    if (chosen != table_in || rec_regs.boot_rewrite || rec_regs.rec_error)
      fail({name, ": the next boot lost the record"});
  endtask

  // The boot that passes 265 over is cut in its erase of 265. Every later
  // boot keeps record N in 264 without the record error and never erases
  // 264, whether it clears 265, passes it over again or takes it as newer.
  task automatic case_pass_over_cut();
    spare_table_t             chosen;
    spare_table_t             newest;
    spare_table_t             moved;
    logic         [SEQ_W-1:0] newest_seq;
    int                       first_log;
    int                       waited;
    string                    name;

    name = "pass-over erase cut";
    build_cut_compaction(1'b1, 1'b0, newest_seq, newest, moved);
    first_log = pe_log.size();
    tear_at   = pe_count;
    reset_dut(3);
    waited = 0;
    while (!power_cut && !rec_regs.ready && waited < BOOT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    tear_at = -1;
    if (!power_cut || pe_log.size() != first_log + 1 || pe_log[first_log].op != PE_ERASE ||
        int'(pe_log[first_log].addr.psect) != PSECT_INFO_BASE + 1)
      fail({name, ": the boot was not cut in the erase of 265"});

    for (int boot = 0; boot < 3; boot++) begin
      first_log = pe_log.size();
      boot_and_check($sformatf("%s boot %0d", name, boot), chosen);
      if (chosen != newest || rec_regs.rec_error || rec_regs.active != 1'b0 ||
          rec_regs.seq != newest_seq)
        fail($sformatf("%s boot %0d: record N not kept in 264, error %0b", name, boot,
                       rec_regs.rec_error));
      for (int index = first_log; index < pe_log.size(); index++)
      if (pe_log[index].op == PE_ERASE && int'(pe_log[index].addr.psect) == PSECT_INFO_BASE)
        fail($sformatf("%s boot %0d: 264 erased", name, boot));
    end
  endtask

  // A passed-over 265 above a full 264 in which no slot is whole or stable
  // (copy 1 weak, copy 2 blank in every slot). The clear of 265 allows the
  // compaction of record N into 265 with the number N + 2 in the same boot.
  task automatic case_pass_over_unwhole();
    spare_table_t             chosen;
    spare_table_t             newest;
    spare_table_t             moved;
    spare_table_t             table_in;
    logic         [SEQ_W-1:0] newest_seq;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = "passed-over sector above a sector without a whole or stable slot";
    build_cut_compaction(1'b1, 1'b0, newest_seq, newest, moved);
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      blank_line(log_index(slot, 2));
      weaken(log_index(slot, 1), 2);
    end
    if (!predict_boot().passed || view_sector(0).any_stable || view_sector(0).any_whole)
      fail({name, ": not planted as a pass-over onto an unstable sector"});

    first_log = pe_log.size();
    boot_and_check(name, chosen);
    if (chosen != newest || rec_regs.rec_error || rec_regs.active != 1'b1 ||
        rec_regs.seq != newest_seq + 2'd2 || int'(rec_regs.next_slot) != 1)
      fail($sformatf("%s: error %0b, active %0b, seq %0d, next slot %0d", name,
                     rec_regs.rec_error, rec_regs.active, rec_regs.seq, rec_regs.next_slot));
    if (pe_log.size() < first_log + 2 || pe_log[first_log].op != PE_ERASE ||
        pe_log[first_log+1].op != PE_ERASE)
      fail({name, ": clear and compaction erase of 265 not seen"});

    table_in = random_table();
    write_record(1'b0, table_in, committed, error_flag);
    if (!committed || error_flag) fail({name, ": record write after the boot failed"});
    boot_and_check({name, " after a write"}, chosen);
    if (chosen != table_in) fail({name, ": new record lost"});
  endtask

  // Sector 264 full, every copy 2 blank and copy 1 of every slot weak in two
  // cells but that of slot 20, so slot 20 is the only stable slot and slot
  // 63 is chosen without being stable. Sector 265 holds older records. The
  // stable slot keeps 264 from being passed over and allows the compaction
  // of slot 63 with its number plus two.
  task automatic case_lower_stable();
    spare_table_t             chosen;
    spare_table_t             newest;
    spare_table_t             table_in;
    sector_view_t             view;
    logic         [SEQ_W-1:0] first_seq;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = "stable slot below an unstable chosen record";
    erase_log();
    first_seq = SEQ_W'(20 + $urandom_range(3000));
    fill_slots(0, LOG_SLOTS, int'(first_seq));
    for (int slot = 0; slot < 5; slot++)
    put_slot_in(1, slot, make_record(first_seq - SEQ_W'(10 - slot), random_table()));
    newest = planted_table(log_index(LOG_SLOTS - 1, 0));
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      blank_line(log_index(slot, 2));
      if (slot != 20) weaken(log_index(slot, 1), 2);
    end

    view = view_sector(0);
    if (view.chosen != LOG_SLOTS - 1 || view.any_whole || !view.any_stable || view.stable ||
        view.third_any)
      fail({name, ": 264 not planted with one stable slot below the chosen one"});

    boot_and_check(name, chosen);
    if (chosen != newest || rec_regs.rec_error || rec_regs.active != 1'b1 ||
        rec_regs.seq != first_seq + SEQ_W'(LOG_SLOTS - 1) + 2'd2 || int'(rec_regs.next_slot) != 1)
      fail($sformatf("%s: record error %0b, active %0b, seq %0d, next slot %0d", name,
                     rec_regs.rec_error, rec_regs.active, rec_regs.seq, rec_regs.next_slot));
    table_in = random_table();
    write_record(1'b0, table_in, committed, error_flag);
    if (!committed || error_flag) fail({name, ": record write after the compaction failed"});
    boot_and_check({name, " after a write"}, chosen);
    if (chosen != table_in) fail({name, ": new record lost"});
  endtask

  // Sector 264 full with no whole slot, copies 0 and 1 of slot 63 complete
  // and its copy 2 cut with four cells left erased. The other slots have
  // copy 1 weak in two cells and copy 2 blank, and 265 holds older records.
  // Slot 63 is stable, so the boot compacts it with its number plus two.
  task automatic case_third_torn();
    spare_table_t             chosen;
    spare_table_t             newest;
    sector_view_t             view;
    logic         [SEQ_W-1:0] first_seq;
    string                    name;

    name = "stable slot with copy 2 cut";
    erase_log();
    first_seq = SEQ_W'(20 + $urandom_range(3000));
    fill_slots(0, LOG_SLOTS, int'(first_seq));
    for (int slot = 0; slot < 5; slot++)
    put_slot_in(1, slot, make_record(first_seq - SEQ_W'(10 - slot), random_table()));
    newest = planted_table(log_index(LOG_SLOTS - 1, 0));
    for (int slot = 0; slot < LOG_SLOTS - 1; slot++) begin
      blank_line(log_index(slot, 2));
      weaken(log_index(slot, 1), 2);
    end
    leave_erased(log_index(LOG_SLOTS - 1, 2), 4);

    view = view_sector(0);
    if (view.chosen != LOG_SLOTS - 1 || view.any_whole || !view.stable)
      fail({name, ": slot 63 not planted stable without a whole slot"});

    boot_and_check(name, chosen);
    if (chosen != newest || rec_regs.rec_error || rec_regs.active != 1'b1 ||
        rec_regs.seq != first_seq + SEQ_W'(LOG_SLOTS - 1) + 2'd2 || int'(rec_regs.next_slot) != 1)
      fail($sformatf("%s: record error %0b, active %0b, seq %0d, next slot %0d", name,
                     rec_regs.rec_error, rec_regs.active, rec_regs.seq, rec_regs.next_slot));
  endtask

  // Sector 264 full with copy 2 written in every slot and no slot whole or
  // stable, and sector 265 holding older records. Variants 0 and 1 leave two
  // cells of copy 0 or copy 1 erased (uncorrectable at every code) with copy
  // 2 complete. Variant 2 leaves copy 1 weak in two cells, so it reads right
  // at nominal only, and cuts copy 2 with two cells left erased. Erasing
  // either sector could remove the only copy of a committed mapping, so the
  // boot ends with the record error and every write is refused before its
  // erase.
  task automatic case_residual(input int variant);
    spare_table_t             chosen;
    spare_table_t             newest;
    sector_view_t             view;
    logic         [SEQ_W-1:0] first_seq;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    name = $sformatf("residual record error, %s", variant == 0 ? "copy 0 uncorrectable" :
                     variant == 1 ? "copy 1 uncorrectable" : "copy 1 weak, copy 2 cut");
    erase_log();
    first_seq = SEQ_W'(20 + $urandom_range(3000));
    fill_slots(0, LOG_SLOTS, int'(first_seq));
    for (int slot = 0; slot < 5; slot++)
    put_slot_in(1, slot, make_record(first_seq - SEQ_W'(10 - slot), random_table()));
    newest = planted_table(log_index(LOG_SLOTS - 1, 0));
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      if (variant < 2) begin
        leave_erased(log_index(slot, variant), 2);
      end else begin
        weaken(log_index(slot, 1), 2);
        leave_erased(log_index(slot, 2), 2);
      end
    end

    view = view_sector(0);
    if (view.chosen != LOG_SLOTS - 1 || view.any_whole || view.any_stable || !view.third_any)
      fail({name, ": 264 not planted without a whole or stable slot"});

    first_log = pe_log.size();
    boot_and_check(name, chosen);
    if (chosen != newest || !rec_regs.rec_error || rec_regs.active != 1'b0 ||
        rec_regs.seq != first_seq + SEQ_W'(LOG_SLOTS - 1) ||
        int'(rec_regs.next_slot) != LOG_SLOTS || pe_log.size() != first_log)
      fail($sformatf("%s: record error %0b, active %0b, seq %0d, next slot %0d, %0d commands",
                     name, rec_regs.rec_error, rec_regs.active, rec_regs.seq,
                     rec_regs.next_slot, pe_log.size() - first_log));
    write_record(1'b1, random_table(), committed, error_flag);
    if (committed || !error_flag || pe_log.size() != first_log)
      fail({name, ": record write not refused before the erase"});
    write_command(1'b0, 1'b1, '0, committed, error_flag);
    if (committed || !error_flag || pe_log.size() != first_log)
      fail({name, ": store not refused before the erase"});
    boot_and_check({name, " second boot"}, chosen);
    if (chosen != newest || !rec_regs.rec_error || rec_regs.active != 1'b0)
      fail({name, ": second boot differs"});
  endtask

  // Store cut in one copy of the trim area of the other sector, booted with
  // read noise. The new word counts only once its third copy was started.
  task automatic case_trim_cut(input int cut_copy);
    spare_table_t           chosen;
    logic [TRIM_WORD_W-1:0] old_word;
    logic [TRIM_WORD_W-1:0] new_word;
    trim_table_t            expected;
    string                  name;
    int                     line;

    name     = $sformatf("trim area cut in copy %0d", cut_copy);
    old_word = make_trim_word(SEQ_W'(40), trim_vectors_good[2]);
    new_word = make_trim_word(SEQ_W'(41), trim_vectors_good[3]);
    erase_log();
    fill_slots(0, 3, 38);
    put_trim(0, old_word);
    for (int copy = 0; copy < cut_copy; copy++) put_trim_copy(1, copy, new_word);

    // first line of the cut copy partly programmed, its second line blank
    line = at(1, TRIM_AREA_LINE + 2 * cut_copy);
    put_line(line, new_word[TRIM_WORD_W-1:DATA_W]);
    for (int cell_index = 0; cell_index < CODE_W; cell_index++)
    if (line_prog[line][cell_index] && $urandom_range(1)) begin
      line_prog[line][cell_index] = 1'b0;
      line_torn[line][cell_index] = 1'b1;
    end

    expected = (cut_copy == 2) ? trim_vectors_good[3] : trim_vectors_good[2];
    for (int boot = 0; boot < 5; boot++) begin
      boot_and_check($sformatf("%s boot %0d", name, boot), chosen);
      if (!load_found_seen || load_table_seen != expected)
        fail($sformatf("%s boot %0d: %s trim table loaded", name, boot,
                       load_table_seen == trim_vectors_good[3] ? "new" : "old"));
    end
  endtask

  // a full sector compacts into the other one
  task automatic case_full_log();
    spare_table_t             chosen;
    spare_table_t             table_in;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    int                       line;
    logic         [SEQ_W-1:0] seq;

    erase_log();
    fill_slots(0, LOG_SLOTS, 7);
    boot_and_check("full log", chosen);
    table_in  = random_table();
    seq       = rec_regs.seq + 1'b1;
    first_log = pe_log.size();
    write_record(1'b1, table_in, committed, error_flag);
    if (!committed || error_flag) fail("full log: write not committed");
    check_after_compaction("full log", first_log, seq, table_in, 1'b0, '0);
    boot_and_check("full log reboot", chosen);
    if (chosen != table_in || rec_regs.active != 1'b1) fail("full log: reboot lost the compaction");

    // an unclean top slot rewritten by a compaction at boot
    erase_log();
    fill_slots(0, LOG_SLOTS, 9);
    line = log_index(LOG_SLOTS - 1, 2);
    line_prog[line][5] = ~line_prog[line][5];
    boot_and_check("full log unclean top", chosen);
    if (rec_regs.rec_error || rec_regs.active != 1'b1)
      fail("full log unclean top: a whole record was not compacted");

    // A full sector of rejected slots with nothing accepted in 265 either:
    // the erase loses nothing, so the empty table compacts with number 2.
    erase_log();
    for (int slot = 0; slot < LOG_SLOTS; slot++) put_slot(slot, {$urandom, $urandom, $urandom, $urandom});
    boot_and_check("full log rejected slots", chosen);
    if (rec_regs.rec_error || rec_regs.active != 1'b1 || chosen != '0 || rec_regs.seq != SEQ_W'(2))
      fail("full log rejected slots: empty table not compacted into 265 with number 2");
    first_log = pe_log.size();
    seq       = rec_regs.seq + 1'b1;
    write_command(1'b0, 1'b1, '0, committed, error_flag);
    if (!committed || error_flag) fail("full log rejected slots: store after the boot failed");
    else check_after_compaction("full log rejected slots store", first_log, seq, '0, 1'b0, '0);

    // a torn slot above a clean top record of a full sector: compaction at boot
    erase_log();
    fill_slots(0, LOG_SLOTS - 1, 13);
    line = log_index(LOG_SLOTS - 1, 0);
    line_prog[line][3] = 1'b1;
    line_prog[line][70] = 1'b1;
    boot_and_check("full log torn top", chosen);
    if (rec_regs.active != 1'b1) fail("full log torn top: no compaction at boot");

    // the last slots abandoned, then the compaction, which skips one number
    erase_log();
    fill_slots(0, LOG_SLOTS - 2, 11);
    boot_and_check("nearly full", chosen);
    table_in = random_table();
    seq      = rec_regs.seq + 2'd2;
    fail_at.push_back(pe_count);
    fail_at.push_back(pe_count + 2);
    first_log = pe_log.size() + 3;
    write_record(1'b0, table_in, committed, error_flag);
    fail_at.delete();
    if (!committed || error_flag) fail("nearly full: write not committed");
    check_after_compaction("nearly full", first_log, seq, table_in, 1'b0, '0);
    boot_and_check("nearly full reboot", chosen);
    if (chosen != table_in) fail("nearly full: reboot lost the table");
  endtask

  // Many writes through three compactions, with a table in use, against a
  // model of the log kept here
  task automatic case_compaction_run();
    spare_table_t             chosen;
    spare_table_t             table_in;
    trim_table_t              trim_table;
    int                       first_log;
    int                       model_next;
    int                       compactions;
    bit                       committed;
    bit                       error_flag;
    logic         [SEQ_W-1:0] seq;

    erase_log();
    trim_table = trim_vectors_good[0];
    put_trim(0, make_trim_word(SEQ_W'(4000), trim_table));
    fill_slots(0, 50, 4001);
    boot_and_check("compaction run", chosen);
    model_next  = rec_regs.next_slot;
    compactions = 0;
    while (compactions < 3) begin
      table_in  = random_table();
      seq       = rec_regs.seq + 1'b1;
      first_log = pe_log.size();
      write_record(1'($urandom_range(1)), table_in, committed, error_flag);
      if (!committed || error_flag) begin
        fail($sformatf("compaction run: write %0d not committed", seq));
        break;
      end
      if (model_next == LOG_SLOTS) begin
        check_after_compaction($sformatf("compaction run %0d", compactions), first_log, seq,
                               table_in, 1'b1, trim_table);
        model_next = 1;
        compactions++;
        boot_and_check($sformatf("compaction run reboot %0d", compactions), chosen);
        if (chosen != table_in) fail("compaction run: reboot lost the table");
      end else begin
        check_after_write($sformatf("compaction run slot %0d", model_next), first_log, model_next,
                          seq, table_in);
        model_next++;
      end
    end
  endtask

  // store: the current table into a new sector, with the table in use
  task automatic case_store();
    spare_table_t             chosen;
    spare_table_t             current;
    trim_table_t              in_use;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    logic         [SEQ_W-1:0] seq;

    // blank log, nothing to lose
    erase_log();
    boot_and_check("store blank", chosen);
    current      = rec_regs.table_;
    in_use       = trim_vectors_good[2];
    use_forced   = 1'b1;
    forced_valid = 1'b1;
    forced_table = in_use;
    seq          = rec_regs.seq + 1'b1;
    first_log    = pe_log.size();
    write_command(1'b0, 1'b1, random_table(), committed, error_flag);
    if (!committed || error_flag) fail("store blank: not committed");
    check_after_compaction("store blank", first_log, seq, current, 1'b1, in_use);
    use_forced = 1'b0;
    boot_and_check("store blank reboot", chosen);
    if (load_table_seen != in_use || rec_regs.active != 1'b1 || chosen != current)
      fail("store blank reboot: stored table or active sector not found");

    erase_log();
    put_trim(0, make_trim_word(SEQ_W'(5), trim_vectors_good[1]));
    fill_slots(0, 12, 20);
    boot_and_check("store setup", chosen);
    if (!load_found_seen || load_table_seen != trim_vectors_good[1])
      fail("store setup: trim table not loaded");
    current      = rec_regs.table_;
    in_use       = trim_vectors_good[2];
    use_forced   = 1'b1;
    forced_valid = 1'b1;
    forced_table = in_use;
    seq          = rec_regs.seq + 1'b1;
    first_log    = pe_log.size();
    write_command(1'b0, 1'b1, random_table(), committed, error_flag);
    if (!committed || error_flag) fail("store: not committed");
    check_after_compaction("store", first_log, seq, current, 1'b1, in_use);
    use_forced = 1'b0;
    boot_and_check("store reboot", chosen);
    if (load_table_seen != in_use || rec_regs.active != 1'b1 || chosen != current)
      fail("store reboot: stored table or active sector not found");

    // a second store moves back to sector 264
    first_log = pe_log.size();
    seq       = rec_regs.seq + 1'b1;
    write_command(1'b0, 1'b1, '0, committed, error_flag);
    if (!committed || error_flag) fail("second store: not committed");
    check_after_compaction("second store", first_log, seq, current, 1'b1, in_use);
    boot_and_check("second store reboot", chosen);
  endtask

  // records in both sectors
  task automatic case_both_sectors();
    spare_table_t chosen;
    line_t        garbage;

    erase_log();
    fill_slots(0, 10, 100);
    for (int slot = 0; slot < 4; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(110 + slot), random_table()));
    boot_and_check("both sectors, 265 newer", chosen);
    if (rec_regs.active != 1'b1) fail("both sectors: 265 not active");

    erase_log();
    fill_slots(0, 6, 4090);
    for (int slot = 0; slot < 3; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(slot), random_table()));
    boot_and_check("both sectors, sequence wrap", chosen);
    if (rec_regs.active != 1'b1) fail("both sectors: wrapped sequence not newer");

    erase_log();
    for (int slot = 0; slot < 5; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(50 + slot), random_table()));
    fill_slots(0, 3, 60);
    boot_and_check("both sectors, 264 newer", chosen);
    if (rec_regs.active != 1'b0) fail("both sectors: 264 not active");

    erase_log();
    fill_slots(0, 3, 60);
    garbage = {$urandom, $urandom, $urandom, $urandom};
    put_slot_in(1, 0, garbage);
    boot_and_check("both sectors, 265 rejected", chosen);

    erase_log();
    for (int slot = 0; slot < 7; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(300 + slot), random_table()));
    boot_and_check("only 265", chosen);

    // a torn top slot of the active 265 is rewritten in 265
    line_prog[at(1, log_index(6, 1))][9] = ~line_prog[at(1, log_index(6, 1))][9];
    boot_and_check("265 unclean top", chosen);
  endtask

  // The newer trim word lies in 265, which holds older records, while 264
  // holds no whole or stable slot, because copy 2 of every slot is blank and
  // copy 1 has two weak cells. The boot rewrites the top record and then
  // finishes the compaction into 265. With a whole record below, the boot
  // finishes at once.
  task automatic case_finish_after_rewrite();
    spare_table_t chosen;
    int           line;

    erase_log();
    for (int slot = 0; slot < 2; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(10 + slot), random_table()));
    put_trim(1, make_trim_word(SEQ_W'(23), trim_vectors_good[4]));
    fill_slots(0, 3, 20);
    put_trim(0, make_trim_word(SEQ_W'(18), trim_vectors_good[5]));
    for (int slot = 0; slot < 3; slot++) begin
      blank_line(log_index(slot, 2));
      weaken(log_index(slot, 1), 2);
    end
    if (view_sector(0).any_stable || !predict_boot().finish_after)
      fail("finish after rewrite: 264 not planted without a stable slot");
    boot_and_check("finish after rewrite", chosen);
    if (rec_regs.active != 1'b1 || rec_regs.seq != SEQ_W'(24))
      fail("finish after rewrite: 265 not active with number 24");
    boot_and_check("finish after rewrite, next boot", chosen);
    if (load_table_seen != trim_vectors_good[4] || rec_regs.active != 1'b1)
      fail("finish after rewrite: next boot changed the table or the sector");

    erase_log();
    for (int slot = 0; slot < 2; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(10 + slot), random_table()));
    put_trim(1, make_trim_word(SEQ_W'(23), trim_vectors_good[4]));
    fill_slots(0, 3, 20);
    put_trim(0, make_trim_word(SEQ_W'(18), trim_vectors_good[5]));
    line = at(0, log_index(2, 2));
    line_prog[line][5] = ~line_prog[line][5];
    line_prog[line][9] = ~line_prog[line][9];
    boot_and_check("finish without rewrite", chosen);
    if (rec_regs.active != 1'b1 || rec_regs.seq != SEQ_W'(24) || int'(rec_regs.next_slot) != 1)
      fail("finish without rewrite: 265 not active with number 24 in slot 0");
  endtask

  // trim area votes
  task automatic case_trim_vote();
    spare_table_t           chosen;
    logic [TRIM_WORD_W-1:0] word;
    logic [TRIM_WORD_W-1:0] other;
    int                     line;

    word = make_trim_word(SEQ_W'(30), trim_vectors_good[3]);

    erase_log();
    fill_slots(0, 2, 1);
    put_trim(0, word);
    boot_and_check("trim good", chosen);
    if (!load_found_seen) fail("trim good: not found");

    put_trim_copy(0, 1, {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom});
    boot_and_check("trim one bad copy", chosen);
    if (!load_found_seen) fail("trim one bad copy: not found");

    put_trim(0, word);
    line = at(0, TRIM_AREA_LINE + 4);
    for (int cell_index = 0; cell_index < 40; cell_index += 3)
    if (line_prog[line][cell_index]) begin
      line_prog[line][cell_index] = 1'b0;
      line_torn[line][cell_index] = 1'b1;
    end
    boot_and_check("trim torn copy", chosen);
    if (!load_found_seen) fail("trim torn copy: not found");

    other = word;
    other[100] = ~other[100];
    put_trim(0, other);
    boot_and_check("trim CRC bad", chosen);
    if (load_found_seen) fail("trim CRC bad: found");

    put_trim(0, trim_vectors_bad_words[0]);
    boot_and_check("trim table rule broken", chosen);
    if (load_found_seen) fail("trim table rule broken: found");

    // both sectors, the newer number wins, also across the wrap
    put_trim(0, make_trim_word(SEQ_W'(4094), trim_vectors_good[4]));
    put_trim(1, make_trim_word(SEQ_W'(3), trim_vectors_good[5]));
    boot_and_check("trim both sectors", chosen);
    if (load_table_seen != trim_vectors_good[5]) fail("trim both sectors: older table taken");

    put_trim(1, trim_vectors_bad_words[1]);
    boot_and_check("trim other sector rejected", chosen);
    if (load_table_seen != trim_vectors_good[4]) fail("trim other sector: good table lost");

    // two blank copies and one good one
    erase_log();
    put_trim_copy(1, 2, word);
    boot_and_check("trim two blank copies", chosen);
    if (load_found_seen) fail("trim two blank copies: found");

    // boot_go late: the log waits for it
    go_delay = 400;
    boot_and_check("late boot_go", chosen);
    go_delay = 3;
  endtask

  // Codes that change after boot_go leave the log pass at the codes taken
  // with boot_go. The reads at the new codes would be flagged by the read stub.
  task automatic case_codes_held();
    spare_table_t chosen;
    int           waited;
    erase_log();
    fill_slots(0, 6, 600);
    for (int slot = 0; slot < 3; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(500 + slot), random_table()));
    reset_dut(3);
    waited = 0;
    while (!go_seen && waited < BOOT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    repeat (40) @(negedge clk);
    cfg.nominal_ref = 8'd110;
    cfg.pv_offset   = 8'd40;
    cfg.ev_offset   = 8'd30;
    wait_ready("codes held");
    if (rec_regs.active != 1'b0 || rec_regs.seq != SEQ_W'(605))
      fail("codes held: wrong choice after the code change");
    cfg = CFG_RESET;
  endtask

  // a store and a repair write in one cycle: the repair write first
  task automatic case_store_meets_write();
    spare_table_t chosen;
    spare_table_t repair_table;
    int           first_log;
    int           waited;
    bit           store_done;
    erase_log();
    fill_slots(0, 5, 700);
    boot_and_check("store meets write setup", chosen);
    repair_table = random_table();
    first_log    = pe_log.size();
    use_forced   = 1'b1;
    forced_valid = 1'b0;
    @(negedge clk);
    rec_repair.cmd_valid = 1'b1;
    rec_repair.cmd_table = repair_table;
    rec_regs.cmd_valid   = 1'b1;
    rec_regs.cmd_store   = 1'b1;
    @(negedge clk);
    rec_repair.cmd_valid = 1'b0;
    store_done = 1'b0;
    waited     = 0;
    while (!store_done && waited < 2 * WRITE_LIMIT) begin
      if (rec_regs.cmd_valid && rec_regs.cmd_ready) begin
        @(negedge clk);
        rec_regs.cmd_valid = 1'b0;
        rec_regs.cmd_store = 1'b0;
      end
      if (rec_regs.done) store_done = 1'b1;
      @(negedge clk);
      waited++;
    end
    use_forced = 1'b0;
    if (!store_done || !rec_regs.committed) fail("store meets write: store not committed");
    if (pe_log.size() - first_log != RECORD_COPIES + 1 + RECORD_COPIES)
      fail($sformatf("store meets write: %0d commands", pe_log.size() - first_log));
    else begin
      check_record_at("store meets write, repair", first_log, 0, 5,
                      make_record(SEQ_W'(705), repair_table));
      if (pe_log[first_log+3].op != PE_ERASE) fail("store meets write: no erase after the write");
      check_record_at("store meets write, store", first_log + 4, 1, 0,
                      make_record(SEQ_W'(706), repair_table));
    end
    boot_and_check("store meets write reboot", chosen);
    if (chosen != repair_table || rec_regs.active != 1'b1)
      fail("store meets write: reboot lost the stored table");
  endtask

  // Power cut at every step of a compaction: erase, six trim lines, three
  // record copies. Sector 265 holds an older log, so a cut erase leaves
  // records in it.
  // With change_mode the write carries BCH over a SECDED log, and the mode of
  // every boot must follow its mapping.
  task automatic case_compaction_reset(input int step, input bit change_mode = 1'b0);
    spare_table_t             chosen;
    spare_table_t             old_table;
    spare_table_t             new_table;
    spare_table_t             first_choice;
    codeword_t                snapshot  [LOG_LINES];
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    logic         [SEQ_W-1:0] old_seq;
    string                    name;

    name = $sformatf("compaction cut at step %0d%s", step, change_mode ? " changing the mode" : "");
    erase_log();
    for (int slot = 0; slot < LOG_SLOTS; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(200 + slot), random_table()));
    put_trim(1, make_trim_word(SEQ_W'(200), trim_vectors_good[6]));
    fill_slots(0, LOG_SLOTS, 264);
    put_trim(0, make_trim_word(SEQ_W'(264), trim_vectors_good[7]));
    boot_and_check({name, " setup"}, old_table);
    old_seq = rec_regs.seq;
    if (rec_regs.active != 1'b0) fail({name, ": setup not on 264"});
    for (int line = 0; line < LOG_LINES; line++) snapshot[line] = line_prog[line];

    if (change_mode) write_mode(MODE_BCH);
    new_table = random_table();
    first_log = pe_log.size();
    tear_at   = pe_count + step;
    write_record(1'b0, new_table, committed, error_flag);
    tear_at = -1;
    if (!power_cut || committed) fail({name, ": the write was not cut"});
    if (pe_log.size() - first_log != step + 1) fail({name, ": cut at another command"});

    for (int boot = 0; boot < 3; boot++) begin
      boot_and_check($sformatf("%s boot %0d", name, boot), chosen);
      for (int line = 0; line < LOG_LINES; line++)
      if (line_prog[line] != snapshot[line]) begin
        fail($sformatf("%s: line %0d of the old log changed", name, line));
        break;
      end
      if (boot == 0) begin
        first_choice = chosen;
        $display("%s: %s mapping, sector %0d active", name, chosen == new_table ? "new" : "old",
                 rec_regs.active);
        if (step <= AREA_LINES - 2 && (chosen != old_table || rec_regs.active != 1'b0 ||
                                        rec_regs.seq != old_seq))
          fail({name, ": old sector not active with its table"});
        if (step >= AREA_LINES - 1 && step <= AREA_LINES + 1 &&
            (chosen != old_table || rec_regs.active != 1'b1 || rec_regs.seq != old_seq + 2'd2))
          fail({name, ": boot did not finish the compaction with the old table"});
        if (step == AREA_LINES + 3 && (chosen != new_table || rec_regs.active != 1'b1))
          fail({name, ": two good copies were lost"});
        if (chosen != old_table && chosen != new_table) fail({name, ": mapping is neither"});
        if (chosen == new_table && rec_regs.active != 1'b1)
          fail({name, ": new mapping outside the new sector"});
        if (step >= AREA_LINES - 1 && rec_regs.active != 1'b1)
          fail({name, ": trim word of the new sector taken but the old sector kept"});
      end else if (chosen != first_choice) begin
        fail({name, ": mapping changed after the first boot"});
      end
      if (rec_regs.mode_use != (change_mode && chosen == new_table ? MODE_BCH : MODE_SECDED))
        fail($sformatf("%s boot %0d: mode %0d does not follow the mapping", name, boot,
                       rec_regs.mode_use));
    end

    // the log goes on from there
    new_table = random_table();
    write_record(1'b1, new_table, committed, error_flag);
    if (!committed) fail({name, ": next write not committed"});
    boot_and_check({name, " after the next write"}, chosen);
    if (chosen != new_table) fail({name, ": next write lost"});
  endtask

  task automatic case_failing_copy();
    spare_table_t             chosen;
    spare_table_t             table_in;
    int                       count;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    logic         [SEQ_W-1:0] seq;
    pe_status_e               statuses   [3] = '{PE_EXHAUSTED, PE_NOT_BLANK, PE_HV_TIMEOUT};

    for (int trial = 0; trial < 3; trial++) begin
      erase_log();
      count = 1 + $urandom_range(30);
      fill_slots(0, count, $urandom_range(3000));
      boot_and_check($sformatf("failing copy %0d setup", trial), chosen);
      table_in    = random_table();
      seq         = rec_regs.seq + 1'b1;
      fail_status = statuses[trial];
      fail_at.push_back(pe_count + trial);
      first_log = pe_log.size() + trial + 1;
      write_record(trial == 1, table_in, committed, error_flag);
      fail_at.delete();
      if (!committed || error_flag) fail($sformatf("failing copy %0d: not committed", trial));
      check_after_write($sformatf("failing copy %0d", trial), first_log, count + 1, seq, table_in);
      boot_and_check($sformatf("failing copy %0d reboot", trial), chosen);
      if (chosen != table_in) fail($sformatf("failing copy %0d: reboot lost the table", trial));
    end
    fail_status = PE_EXHAUSTED;
  endtask

  // both issuers at once: repair first, the register command after it
  task automatic case_two_issuers();
    spare_table_t chosen;
    spare_table_t repair_table;
    spare_table_t regs_table;
    int           waited;
    int           first_log;
    int           count;
    bit           regs_done_seen;
    bit           repair_done_seen;

    erase_log();
    count = 3;
    fill_slots(0, count, 40);
    boot_and_check("two issuers setup", chosen);
    repair_table = random_table();
    regs_table   = random_table();
    first_log    = pe_log.size();
    @(negedge clk);
    rec_repair.cmd_valid = 1'b1;
    rec_repair.cmd_table = repair_table;
    rec_regs.cmd_valid   = 1'b1;
    rec_regs.cmd_table   = regs_table;
    @(negedge clk);
    rec_repair.cmd_valid = 1'b0;
    if (!rec_regs.busy) fail("two issuers: not busy after the accept");
    regs_done_seen   = 1'b0;
    repair_done_seen = 1'b0;
    waited           = 0;
    while (!regs_done_seen && waited < 2 * WRITE_LIMIT) begin
      if (rec_repair.done) begin
        repair_done_seen = 1'b1;
        if (!rec_repair.committed) fail("two issuers: repair write not committed");
      end
      if (rec_regs.done) begin
        regs_done_seen = 1'b1;
        if (!rec_regs.committed) fail("two issuers: register write not committed");
      end
      if (rec_regs.cmd_valid && rec_regs.cmd_ready) begin
        if (!repair_done_seen) fail("two issuers: register command accepted first");
        @(negedge clk);
        rec_regs.cmd_valid = 1'b0;
      end
      @(negedge clk);
      waited++;
    end
    if (!regs_done_seen || !repair_done_seen) fail("two issuers: a write did not finish");
    if (pe_log.size() - first_log == 2 * RECORD_COPIES) begin
      if (pe_log[first_log].data != make_record(SEQ_W'(43), repair_table))
        fail("two issuers: repair record not first");
      if (pe_log[first_log+3].data != make_record(SEQ_W'(44), regs_table))
        fail("two issuers: register record not second");
    end else begin
      fail("two issuers: wrong number of program commands");
    end
    check_cam("two issuers", regs_table);
    boot_and_check("two issuers reboot", chosen);
    if (chosen != regs_table) fail("two issuers: reboot chose another table");
  endtask

  // a reset in the middle of the boot load starts it again
  task automatic case_reset_mid_boot();
    spare_table_t chosen;
    erase_log();
    fill_slots(0, 20, 60);
    put_line(log_index(19, 1), make_record(SEQ_W'(79), random_table()));
    for (int trial = 0; trial < 4; trial++) begin
      reset_dut(2);
      repeat ($urandom_range(3000)) @(negedge clk);
    end
    boot_and_check("reset mid boot", chosen);
  endtask

  // other reference codes
  task automatic case_other_codes();
    spare_table_t chosen;
    erase_log();
    fill_slots(0, 4, 70);
    cfg.nominal_ref = 8'd100;
    cfg.ev_offset   = 8'd30;
    boot_and_check("nominal 100", chosen);
    cfg.nominal_ref = 8'd10;
    cfg.ev_offset   = 8'd40;
    boot_and_check("erase-verify code floored", chosen);
    cfg.nominal_ref = 8'd240;
    cfg.pv_offset   = 8'd40;
    cfg.ev_offset   = 8'd16;
    boot_and_check("program-verify code saturated", chosen);
    cfg = CFG_RESET;

    // reads accepted at about the macro's own pace
    rd_ready_percent = 8;
    boot_and_check("slow reads", chosen);
    rd_ready_percent = 70;
  endtask

  // ---------------------------------------------------------------------------
  // Record mode
  // ---------------------------------------------------------------------------
  // REC_MODE.STORE write in one cycle, as the register block makes it
  task automatic write_mode(input ecc_mode_e mode);
    @(negedge clk);
    rec_regs.mode_wr_valid = 1'b1;
    rec_regs.mode_wr_data  = mode;
    @(negedge clk);
    rec_regs.mode_wr_valid = 1'b0;
    expect_store           = mode;
    if (rec_regs.mode_store != mode || rec_repair.mode_store != mode)
      fail($sformatf("REC_MODE.STORE %0d after a write of %0d", rec_regs.mode_store, mode));
  endtask

  // Record write whose start meets a REC_MODE write: on the edge before the
  // accepting edge (before_start), or on that edge.
  task automatic write_meeting_mode(input string name, input bit before_start,
                                    input ecc_mode_e mode, input spare_table_t table_in);
    int        first_log;
    int        slot;
    int        waited;
    ecc_mode_e old_mode;
    logic [SEQ_W-1:0] seq;
    old_mode  = expect_store;
    first_log = pe_log.size();
    slot      = rec_regs.next_slot;
    seq       = rec_regs.seq + 1'b1;
    @(negedge clk);
    rec_regs.mode_wr_valid = 1'b1;
    rec_regs.mode_wr_data  = mode;
    if (!before_start) begin
      rec_regs.cmd_valid = 1'b1;
      rec_regs.cmd_table = table_in;
      if (!rec_regs.cmd_ready) fail({name, ": store not idle at the start"});
    end
    @(negedge clk);
    rec_regs.mode_wr_valid = 1'b0;
    if (before_start) begin
      rec_regs.cmd_valid = 1'b1;
      rec_regs.cmd_table = table_in;
      if (!rec_regs.cmd_ready) fail({name, ": store not idle at the start"});
      @(negedge clk);
    end
    rec_regs.cmd_valid = 1'b0;
    if (!rec_regs.busy) fail({name, ": write not accepted on the expected edge"});
    waited = 0;
    while (!rec_regs.done && waited < WRITE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!rec_regs.done || !rec_regs.committed) fail({name, ": write not committed"});
    expect_store = before_start ? mode : old_mode;
    check_after_write(name, first_log, slot, seq, table_in);
    expect_store = mode;
    if (rec_regs.mode_store != mode) fail({name, ": REC_MODE.STORE lost"});
  endtask

  // Both record types are accepted, the top accepted slot gives the mode,
  // and any other type is rejected even with a good CRC.
  task automatic case_record_types();
    spare_table_t chosen;
    spare_table_t upper;
    logic [3:0]   others[4] = '{4'h0, 4'h9, 4'hC, 4'hF};

    erase_log();
    upper = random_table();
    put_slot(0, make_record(SEQ_W'(40), random_table(), MODE_SECDED));
    put_slot(1, make_record(SEQ_W'(41), random_table(), MODE_BCH));
    put_slot(2, make_record(SEQ_W'(42), upper, MODE_BCH));
    boot_and_check("BCH top record", chosen);
    if (chosen != upper || rec_regs.mode_use != MODE_BCH) fail("BCH top record: not taken");

    erase_log();
    upper = random_table();
    put_slot(0, make_record(SEQ_W'(7), random_table(), MODE_BCH));
    put_slot(1, make_record(SEQ_W'(8), upper, MODE_SECDED));
    boot_and_check("SECDED over BCH", chosen);
    if (chosen != upper || rec_regs.mode_use != MODE_SECDED) fail("SECDED over BCH: not taken");

    // a record of another type above a BCH record is rewritten as BCH
    foreach (others[index]) begin
      erase_log();
      upper = random_table();
      put_slot(0, make_record(SEQ_W'(60), random_table(), MODE_SECDED));
      put_slot(1, make_record(SEQ_W'(61), upper, MODE_BCH));
      put_slot(2, make_typed(others[index], SEQ_W'(62), random_table()));
      boot_and_check($sformatf("type %h rejected", others[index]), chosen);
      if (chosen != upper || rec_regs.mode_use != MODE_BCH || !rec_regs.boot_rewrite)
        fail($sformatf("type %h rejected: not the BCH record below", others[index]));
    end

    // the newer sector gives the mode
    erase_log();
    fill_slots(0, 5, 100);
    for (int slot = 0; slot < 2; slot++)
    put_slot_in(1, slot, make_record(SEQ_W'(110 + slot), random_table(), MODE_BCH));
    boot_and_check("BCH in 265", chosen);
    if (rec_regs.active != 1'b1 || rec_regs.mode_use != MODE_BCH) fail("BCH in 265: not taken");

    // a full sector of BCH records compacts with its own type
    erase_log();
    for (int slot = 0; slot < LOG_SLOTS; slot++)
    put_slot(slot, make_record(SEQ_W'(900 + slot), random_table(), MODE_BCH));
    line_prog[log_index(LOG_SLOTS - 1, 1)][30] = ~line_prog[log_index(LOG_SLOTS - 1, 1)][30];
    boot_and_check("BCH full sector, unclean top", chosen);
    if (rec_regs.active != 1'b1 || rec_regs.mode_use != MODE_BCH)
      fail("BCH full sector: not compacted in BCH mode");
  endtask

  // REC_MODE.STORE writes, the records they reach and the next boot
  task automatic case_mode_store();
    spare_table_t             chosen;
    spare_table_t             table_in;
    spare_table_t             current;
    trim_table_t              in_use;
    int                       first_log;
    bit                       committed;
    bit                       error_flag;
    logic         [SEQ_W-1:0] seq;

    erase_log();
    fill_slots(0, 4, 300);
    boot_and_check("mode store setup", chosen);
    if (rec_regs.mode_use != MODE_SECDED) fail("mode store setup: not SECDED");

    // a BCH record from each issuer, with the mode in use kept
    write_mode(MODE_BCH);
    for (int issuer = 0; issuer < 2; issuer++) begin
      table_in  = random_table();
      first_log = pe_log.size();
      seq       = rec_regs.seq + 1'b1;
      write_record(1'(issuer), table_in, committed, error_flag);
      if (!committed || error_flag) fail("mode store: write not committed");
      check_after_write($sformatf("mode store, issuer %0d", issuer), first_log,
                        rec_regs.next_slot - 1, seq, table_in);
      if (rec_regs.mode_use != MODE_SECDED) fail("mode store: mode in use changed before a boot");
    end
    boot_and_check("mode store reboot", chosen);
    if (chosen != table_in || rec_regs.mode_use != MODE_BCH || rec_regs.mode_store != MODE_BCH)
      fail("mode store reboot: not in BCH mode");

    // a mode write on the accepting edge reaches only the next record
    write_meeting_mode("mode on the start edge", 1'b0, MODE_SECDED, random_table());
    write_meeting_mode("mode before the start edge", 1'b1, MODE_BCH, random_table());
    write_meeting_mode("mode on the start edge, back", 1'b0, MODE_SECDED, random_table());
    if (rec_regs.mode_use != MODE_BCH) fail("mode meetings: mode in use changed");
    boot_and_check("mode meetings reboot", chosen);
    if (rec_regs.mode_use != MODE_BCH) fail("mode meetings reboot: not the mode of the top record");

    // a store carries STORE into the new sector
    write_mode(MODE_SECDED);
    current      = rec_regs.table_;
    in_use       = trim_vectors_good[3];
    use_forced   = 1'b1;
    forced_valid = 1'b1;
    forced_table = in_use;
    seq          = rec_regs.seq + 1'b1;
    first_log    = pe_log.size();
    write_command(1'b0, 1'b1, random_table(), committed, error_flag);
    if (!committed || error_flag) fail("mode store: store not committed");
    check_after_compaction("mode store, store", first_log, seq, current, 1'b1, in_use);
    use_forced = 1'b0;
    boot_and_check("mode store, store reboot", chosen);
    if (rec_regs.mode_use != MODE_SECDED || chosen != current)
      fail("mode store, store reboot: not back in SECDED mode");
  endtask

  // Power loss in copy tear_copy of a record that changes the mode, then
  // several boots. The mode follows the mapping and never changes after the
  // first boot.
  task automatic case_torn_mode(input int tear_copy, input ecc_mode_e old_mode, input int trial);
    spare_table_t             chosen;
    spare_table_t             old_table;
    spare_table_t             new_table;
    ecc_mode_e                new_mode;
    ecc_mode_e                first_mode;
    bit                       committed;
    bit                       error_flag;
    string                    name;

    new_mode = (old_mode == MODE_BCH) ? MODE_SECDED : MODE_BCH;
    name = $sformatf("torn mode change copy %0d to %s trial %0d", tear_copy,
                     new_mode == MODE_BCH ? "BCH" : "SECDED", trial);
    erase_log();
    for (int slot = 0; slot < 1 + $urandom_range(20); slot++)
    put_slot(slot, make_record(SEQ_W'(1500 + slot), random_table(), old_mode));
    boot_and_check({name, " setup"}, old_table);
    if (rec_regs.mode_use != old_mode) fail({name, ": setup mode"});
    write_mode(new_mode);
    new_table = random_table();
    tear_at   = pe_count + tear_copy;
    write_record(1'($urandom_range(1)), new_table, committed, error_flag);
    tear_at = -1;
    if (!power_cut) fail({name, ": the write finished without the power cut"});

    for (int boot = 0; boot < 3; boot++) begin
      boot_and_check($sformatf("%s boot %0d", name, boot), chosen);
      if (chosen != old_table && chosen != new_table)
        fail({name, ": mapping is neither the old nor the new one"});
      if (rec_regs.mode_use != (chosen == new_table ? new_mode : old_mode))
        fail($sformatf("%s boot %0d: mode %0d does not follow the mapping", name, boot,
                       rec_regs.mode_use));
      if (tear_copy == 0 && rec_regs.mode_use != old_mode)
        fail({name, ": torn first copy took effect"});
      if (tear_copy == 2 && rec_regs.mode_use != new_mode)
        fail({name, ": two good copies were lost"});
      if (boot == 0) begin
        first_mode = rec_regs.mode_use;
        $display("%s: resolved to the %s mode", name, first_mode == new_mode ? "new" : "old");
      end else if (rec_regs.mode_use != first_mode) begin
        fail({name, ": mode changed after the first boot"});
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trim word vectors, checked against the bench CRC and table rules
  // ---------------------------------------------------------------------------

  task automatic read_trim_vectors();
    string                  path;
    int                     file;
    int                     count;
    string                  text;
    logic [TRIM_WORD_W-1:0] word;
    int                     ok;
    if (!$value$plusargs("trim_vectors=%s", path)) path = "dv/cases/rec_trim_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while ($fgets(
        text, file
    ) > 0) begin
      if (text.len() == 0 || text[0] == "#") continue;
      if ($sscanf(text, "%h %d", word, ok) != 2) begin
        fail($sformatf("unparsed trim vector line: %s", text));
        continue;
      end
      if (word[31:0] != crc32_bytes(word[255:32], WORD_BYTES))
        fail($sformatf("bench trim CRC differs on %h", word));
      if (bench_table_ok(word_table(word)) != 1'(ok))
        fail($sformatf("bench table rules differ on %h", word));
      if (make_trim_word(word[251:240], word_table(word)) != word)
        fail($sformatf("bench trim word layout differs on %h", word));
      if (ok != 0) trim_vectors_good.push_back(word_table(word));
      else trim_vectors_bad_words.push_back(word);
      count++;
    end
    $fclose(file);
    if (trim_vectors_good.size() < 8 || trim_vectors_bad_words.size() < 2)
      fail($sformatf("only %0d trim vectors read", count));
    $display("trim vectors checked: %0d", count);
  endtask

  // ---------------------------------------------------------------------------
  // CRC reference check against the vector file
  // ---------------------------------------------------------------------------
  task automatic check_crc_vectors();
    string        path;
    int           file;
    int           count;
    string        text;
    logic  [95:0] body;
    logic  [31:0] crc;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/cases/rec_crc_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while ($fgets(
        text, file
    ) > 0) begin
      if (text.len() == 0 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h", body, crc) != 2) begin
        fail($sformatf("unparsed vector line: %s", text));
        continue;
      end
      if (crc32_body(body) != crc) fail($sformatf("bench CRC of %h differs from %h", body, crc));
      count++;
    end
    $fclose(file);
    if (count < 100) fail($sformatf("only %0d CRC vectors read", count));
    $display("CRC vectors checked: %0d", count);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rec_regs.cmd_valid   = 1'b0;
    rec_regs.cmd_table   = '0;
    rec_regs.cmd_store   = 1'b0;
    rec_repair.cmd_valid = 1'b0;
    rec_repair.cmd_table = '0;
    rec_repair.cmd_store = 1'b0;
    rec_regs.mode_wr_valid   = 1'b0;
    rec_regs.mode_wr_data    = MODE_SECDED;
    rec_repair.mode_wr_valid = 1'b0;
    rec_repair.mode_wr_data  = MODE_SECDED;
    erase_log();

    check_crc_vectors();
    read_trim_vectors();
    case_no_records();
    case_many_slots();
    case_highest_slot_wins();
    case_rejected_slots();
    case_bit_errors();
    case_check_cell_only();
    case_torn_slot_below();
    for (int tear_copy = 0; tear_copy < RECORD_COPIES; tear_copy++)
    for (int trial = 0; trial < (tear_copy == 1 ? 6 : 2); trial++)
    case_torn_write(tear_copy, trial);
    case_full_log();
    case_failing_copy();
    case_two_issuers();
    case_reset_mid_boot();
    case_other_codes();
    case_both_sectors();
    case_codes_held();
    case_store_meets_write();
    case_trim_vote();
    for (int copy = 0; copy < RECORD_COPIES; copy++) case_full_drift(copy);
    for (int variant = 0; variant < 3; variant++) case_full_newest(variant);
    for (int variant = 0; variant < 4; variant++) case_full_unwhole(variant);
    for (int torn = 0; torn < 2; torn++)
    for (int trim_cut = 0; trim_cut < 2; trim_cut++) case_cut_compaction(1'(torn), 1'(trim_cut));
    case_pass_over_cut();
    case_pass_over_unwhole();
    case_lower_stable();
    case_third_torn();
    for (int variant = 0; variant < 3; variant++) case_residual(variant);
    for (int tear_copy = 0; tear_copy < RECORD_COPIES; tear_copy++)
    for (int trial = 0; trial < 3; trial++) case_full_torn(tear_copy, trial);
    for (int tear_copy = 0; tear_copy < RECORD_COPIES; tear_copy++)
    for (int trial = 0; trial < 2; trial++) case_full_torn(tear_copy, trial, 1'b1);
    for (int copy = 0; copy < RECORD_COPIES; copy++) case_trim_cut(copy);
    case_finish_after_rewrite();
    case_store();
    case_compaction_run();
    for (int step = 0; step < 1 + AREA_LINES + RECORD_COPIES; step++)
    for (int trial = 0; trial < (step == AREA_LINES + 2 ? 4 : 1); trial++)
    case_compaction_reset(step);
    for (int step = 0; step < 1 + AREA_LINES + RECORD_COPIES; step++)
    case_compaction_reset(step, 1'b1);
    case_record_types();
    case_mode_store();
    for (int tear_copy = 0; tear_copy < RECORD_COPIES; tear_copy++)
    for (int trial = 0; trial < (tear_copy == 1 ? 4 : 2); trial++)
    case_torn_mode(tear_copy, trial == 1 ? MODE_BCH : MODE_SECDED, trial);

    if (errors == 0) $display("PASS tb_record_store");
    else $display("FAIL tb_record_store: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_record_store failed");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (20_000_000) @(posedge clk);
    $fatal(1, "tb_record_store: watchdog expired");
  end

endmodule
