// =============================================================================
// tb_record_store.sv : record store unit testbench
// =============================================================================

module tb_record_store;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench constants
  // ---------------------------------------------------------------------------
  localparam int LOG_LINES = LOG_SLOTS * RECORD_COPIES;
  localparam int BOOT_LIMIT = 100_000;
  localparam int WRITE_LIMIT = 20_000;
  localparam int TEAR_CELLS_MAX = 3;

  typedef struct {
    bit               exact;
    spare_table_t     table_;
    logic [SEQ_W-1:0] seq;
    int               next_slot;
    bit               rewrite;
    bit               rec_error;
    int               rewrite_slot;
    line_t            rewrite_record;
  } boot_expect_t;

  typedef struct {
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

  always #1 clk = ~clk;

  cbr_bank_if rd ();
  cbr_pe_if pe ();
  cbr_cam_upd_if cam ();
  cbr_rec_if rec_regs ();
  cbr_rec_if rec_repair ();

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
      .rec_repair(rec_repair)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Information block model
  // ---------------------------------------------------------------------------
  // Each log line keeps the codeword it was last programmed with, the cells
  // that are programmed, and torn cells that read 0 at the erase-verify code
  // and at random at nominal.
  codeword_t line_target[LOG_LINES];
  codeword_t line_prog  [LOG_LINES];
  codeword_t line_torn  [LOG_LINES];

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
  function automatic logic [31:0] crc32_body(input logic [95:0] body);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = 11; byte_index >= 0; byte_index--) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ body[byte_index*8+bit_index]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic line_t make_record(input logic [SEQ_W-1:0] seq, input spare_table_t table_in);
    logic [95:0] body;
    body = {RECORD_TYPE, seq, table_in};
    return {body, crc32_body(body)};
  endfunction

  function automatic int log_index(input int slot, input int copy);
    return copy * LOG_SLOTS + slot;
  endfunction

  function automatic void erase_log();
    for (int line = 0; line < LOG_LINES; line++) begin
      line_target[line] = '1;
      line_prog[line]   = '0;
      line_torn[line]   = '0;
    end
  endfunction

  function automatic void put_line(input int line, input line_t data);
    line_target[line] = encode(data);
    line_prog[line]   = ~line_target[line];
    line_torn[line]   = '0;
  endfunction

  function automatic void put_slot(input int slot, input line_t data);
    for (int copy = 0; copy < RECORD_COPIES; copy++) put_line(log_index(slot, copy), data);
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
  // Bank read stub
  // ---------------------------------------------------------------------------
  response_t rsp_queue              [$];
  int        rd_ready_percent = 70;
  int        rd_latency_max = 14;
  int        last_due = 0;
  logic      rd_ready_random = 1'b0;
  ref_t      ev_ref;

  assign ev_ref = (cfg.nominal_ref >= (cfg.ev_offset >> 1)) ? cfg.nominal_ref - (cfg.ev_offset >> 1) : '0;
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
        bit        erase_verify;
        line = int'(rd.req_addr.line);
        if (rd.req_addr.psect != PSECT_W'(PSECT_INFO_BASE) || line >= LOG_LINES ||
            rd.req_op != OP_READ || rd.req_votes != VOTE_1) begin
          $error("read request outside the log: psect %0d line %0d", rd.req_addr.psect, line);
          errors++;
          line = 0;
        end
        if (rd.req_ref == ev_ref) erase_verify = 1'b1;
        else if (rd.req_ref == cfg.nominal_ref) erase_verify = 1'b0;
        else begin
          $error("read at unexpected code %0d", rd.req_ref);
          errors++;
          erase_verify = 1'b0;
        end
        response.raw = read_cells(line, erase_verify);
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
    return fail_copy ? fail_status : PE_OK;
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
        bit      tear;
        bit      fail_copy;
        line = int'(pe.cmd_addr.line);
        if (pe.cmd_addr.psect != PSECT_W'(PSECT_INFO_BASE) || line >= LOG_LINES ||
            pe.cmd_op != PE_PROG || pe.cmd_lsect_valid) begin
          $error("program command outside the log: psect %0d line %0d", pe.cmd_addr.psect, line);
          errors++;
          line = 0;
        end
        tear = (pe_count == tear_at);
        fail_copy = 1'b0;
        foreach (fail_at[index]) if (fail_at[index] == pe_count) fail_copy = 1'b1;
        entry.addr   = pe.cmd_addr;
        entry.data   = pe.cmd_data;
        entry.status = program_line(line, pe.cmd_data, tear, fail_copy);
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
    if (fields.rtype != RECORD_TYPE) return 1'b0;
    if (crc32_body(record[DATA_W-1:32]) != fields.crc) return 1'b0;
    for (int first = 0; first < SPARES; first++) begin
      if (fields.table_[first].state == SPARE_BAD) return 1'b0;
      for (int second = first + 1; second < SPARES; second++)
      if (fields.table_[first].state == SPARE_MAPPED &&
            fields.table_[second].state == SPARE_MAPPED &&
            fields.table_[first].lsect == fields.table_[second].lsect)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Torn cells make a slot's nominal reads uncertain. The prediction is exact
  // only when every uncertain slot lies below the chosen slot.
  function automatic boot_expect_t predict_boot();
    boot_expect_t expect_boot;
    bit           nonblank      [LOG_SLOTS];
    bit           uncertain     [LOG_SLOTS];
    bit           accepted      [LOG_SLOTS];
    bit           clean         [LOG_SLOTS];
    line_t        voted         [LOG_SLOTS];
    int           top;
    int           chosen;
    record_t      chosen_fields;

    top    = -1;
    chosen = -1;
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      line_t data [RECORD_COPIES];
      bit    error[RECORD_COPIES];
      nonblank[slot]  = 1'b0;
      uncertain[slot] = 1'b0;
      accepted[slot]  = 1'b0;
      clean[slot]     = 1'b0;
      voted[slot]     = '0;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        int line;
        line = log_index(slot, copy);
        if (read_cells(line, 1'b1) != '1) nonblank[slot] = 1'b1;
        if (line_torn[line] != '0) uncertain[slot] = 1'b1;
      end
      if (!nonblank[slot]) continue;
      top = slot;
      if (uncertain[slot]) continue;
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        bit single;
        bit double_error;
        int line;
        line = log_index(slot, copy);
        decode(line, read_cells(line, 1'b0), data[copy], single, double_error);
        error[copy] = single || double_error;
      end
      voted[slot] = (data[0] & data[1]) | (data[0] & data[2]) | (data[1] & data[2]);
      accepted[slot] = record_ok(voted[slot]);
      clean[slot] = !error[0] && !error[1] && !error[2] && data[0] == voted[slot] &&
                    data[1] == voted[slot] && data[2] == voted[slot];
      if (accepted[slot]) chosen = slot;
    end

    expect_boot.exact = 1'b1;
    for (int slot = chosen + 1; slot < LOG_SLOTS; slot++)
    if (uncertain[slot]) expect_boot.exact = 1'b0;

    chosen_fields              = record_t'(chosen >= 0 ? voted[chosen] : '0);
    expect_boot.table_         = chosen >= 0 ? chosen_fields.table_ : '0;
    expect_boot.seq            = chosen >= 0 ? chosen_fields.seq : '0;
    expect_boot.rewrite        = top >= 0 && (chosen < 0 || !clean[chosen] || top != chosen);
    expect_boot.rec_error      = 1'b0;
    expect_boot.next_slot      = top + 1;
    expect_boot.rewrite_slot   = -1;
    expect_boot.rewrite_record = '0;
    if (expect_boot.rewrite) begin
      if (top + 1 >= LOG_SLOTS) begin
        expect_boot.rec_error = 1'b1;
        expect_boot.next_slot = LOG_SLOTS;
      end else begin
        expect_boot.rewrite_slot   = top + 1;
        expect_boot.rewrite_record = make_record(expect_boot.seq + 1'b1, expect_boot.table_);
        expect_boot.seq            = expect_boot.seq + 1'b1;
        expect_boot.next_slot      = top + 2;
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
        table_out[spare].state = SPARE_MAPPED;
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
      mapped = table_in[spare].state == SPARE_MAPPED;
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

  function automatic void check_record_writes(input string name, input int first_log,
                                              input int slot, input line_t record);
    if (pe_log.size() - first_log != RECORD_COPIES) begin
      fail($sformatf(
           "%s: %0d program commands, expected %0d", name, pe_log.size() - first_log, RECORD_COPIES
           ));
      return;
    end
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      pe_log_t entry;
      entry = pe_log[first_log+copy];
      if (int'(entry.addr.line) != log_index(slot, copy))
        fail($sformatf(
             "%s: copy %0d written to line %0d, expected %0d",
             name,
             copy,
             entry.addr.line,
             log_index(
                 slot, copy
             )
             ));
      if (entry.data != record)
        fail($sformatf("%s: copy %0d data %h, expected %h", name, copy, entry.data, record));
    end
  endfunction

  // Boot and compare against the model. Returns the table the store chose.
  task automatic boot_and_check(input string name, output spare_table_t table_out);
    boot_expect_t expect_boot;
    int           first_log;
    expect_boot = predict_boot();
    first_log   = pe_log.size();
    reset_dut(3);
    wait_ready(name);
    table_out = rec_regs.table_;
    check_cam(name, rec_regs.table_);
    if (!expect_boot.exact) return;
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
    if (expect_boot.rewrite_slot >= 0)
      check_record_writes(name, first_log, expect_boot.rewrite_slot, expect_boot.rewrite_record);
    else if (pe_log.size() != first_log)
      fail($sformatf("%s: %0d unexpected program commands", name, pe_log.size() - first_log));
    if (rec_regs.busy || rec_repair.busy || !rec_repair.ready)
      fail($sformatf(
           "%s: state after boot busy=%0b ready=%0b", name, rec_regs.busy, rec_repair.ready));
  endtask

  // Issue one record write and wait for its done. A power cut ends the wait.
  task automatic write_record(input bit from_repair, input spare_table_t table_in,
                              output bit committed, output bit error_flag);
    int waited;
    @(negedge clk);
    if (from_repair) begin
      rec_repair.cmd_valid = 1'b1;
      rec_repair.cmd_table = table_in;
    end else begin
      rec_regs.cmd_valid = 1'b1;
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

  // Expected state after a committed write of table_in
  task automatic check_after_write(input string name, input int first_log, input int slot,
                                   input logic [SEQ_W-1:0] seq, input spare_table_t table_in);
    line_t record;
    record = make_record(seq, table_in);
    check_record_writes(name, first_log, slot, record);
    @(negedge clk);
    if (rec_regs.table_ != table_in) fail($sformatf("%s: table not updated", name));
    if (rec_regs.seq != seq) fail($sformatf("%s: seq %0d, expected %0d", name, rec_regs.seq, seq));
    if (int'(rec_regs.next_slot) != slot + 1)
      fail($sformatf("%s: next slot %0d, expected %0d", name, rec_regs.next_slot, slot + 1));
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
    fields = record_t'(make_record(SEQ_W'(32), random_table()));
    fields.table_[3].state = SPARE_BAD;
    put_slot(2, make_record(fields.seq, fields.table_));
    boot_and_check("invalid spare state", chosen);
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

  task automatic case_full_log();
    spare_table_t chosen;
    spare_table_t previous;
    int           first_log;
    int           swaps;
    bit           committed;
    bit           error_flag;
    int           line;

    erase_log();
    fill_slots(0, LOG_SLOTS, 7);
    boot_and_check("full log", chosen);
    first_log = pe_log.size();
    swaps     = swap_count;
    write_record(1'b1, random_table(), committed, error_flag);
    if (committed || !error_flag) fail("full log: write not refused");
    if (!rec_regs.rec_error) fail("full log: record error not raised");
    if (pe_log.size() != first_log || swap_count != swaps)
      fail("full log: log or CAM touched by a refused write");
    check_cam("full log after refusal", chosen);

    // an unclean top slot that cannot be rewritten
    erase_log();
    fill_slots(0, LOG_SLOTS, 9);
    line = log_index(LOG_SLOTS - 1, 2);
    line_prog[line][5] = ~line_prog[line][5];
    boot_and_check("full log unclean top", chosen);

    // log full after the last slot is abandoned
    erase_log();
    fill_slots(0, LOG_SLOTS - 2, 11);
    boot_and_check("nearly full", previous);
    first_log = pe_log.size();
    fail_at.push_back(pe_count);
    fail_at.push_back(pe_count + 2);
    write_record(1'b0, random_table(), committed, error_flag);
    fail_at.delete();
    if (committed || !error_flag) fail("nearly full: write did not fail");
    if (pe_log.size() - first_log != 3) fail("nearly full: copies written after the slots ran out");
    @(negedge clk);
    if (rec_regs.next_slot != (SLOT_W + 1)'(LOG_SLOTS)) fail("nearly full: next slot not 64");
    if (rec_regs.table_ != previous) fail("nearly full: table changed by a failed write");
    check_cam("nearly full after failure", previous);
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
    cfg = CFG_RESET;

    // reads accepted at about the macro's own pace
    rd_ready_percent = 8;
    boot_and_check("slow reads", chosen);
    rd_ready_percent = 70;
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
    rec_repair.cmd_valid = 1'b0;
    rec_repair.cmd_table = '0;
    erase_log();

    check_crc_vectors();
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
