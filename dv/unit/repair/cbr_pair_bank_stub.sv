// =============================================================================
// cbr_pair_bank_stub.sv : BCH-mode bank stand-in for the repair bench
// =============================================================================

module cbr_pair_bank_stub
  import cbr_pkg::*;
  import cbr_ref_bch_pkg::*;
#(
    parameter int unsigned READ_LATENCY   = 6,
    parameter int unsigned READ_CREDIT    = 3,
    parameter int unsigned PE_LATENCY     = 20,
    parameter int unsigned RECORD_LATENCY = 12
) (
    input logic clk,
    input logic rst_n,

    cbr_bank_if.arb  rd,
    cbr_pe_if.engine pe,
    cbr_rec_if.store rec
);

  // ---------------------------------------------------------------------------
  // Array and faults
  // ---------------------------------------------------------------------------
  // Cells of a line not in the map are erased. The decay fault replaces a
  // programmed pair by the codeword of other data, which then reads clean,
  // or by an uncorrectable pattern in its check cells, and the weak pair ends its program
  // EXHAUSTED. The spoiled pair turns uncorrectable after its first read.
  codeword_t    cells                      [int];
  bit           store_ready = 1'b0;
  spare_table_t table_q = '0;
  int           weak_erase_psect = -1;
  int           decay_psect = -1;
  int           decay_line = -1;
  int           weak_psect = -1;
  int           weak_line = -1;
  bit           decay_uncorrectable = 1'b0;
  int           spoil_psect = -1;
  int           spoil_line = -1;

  typedef struct {
    int    psect;
    int    line;
    line_t data;
    line_t data_hi;
  } program_t;

  program_t program_log    [$];
  int       pair_reads = 0;
  int       errors = 0;

  function automatic int key(input int psect, input int line);
    return psect * LINES + line;
  endfunction

  function automatic codeword_t cell_line(input int psect, input int line);
    if (cells.exists(key(psect, line))) return cells[key(psect, line)];
    return '1;
  endfunction

  function automatic ref_pair_t read_pair(input int psect, input int line);
    ref_pair_t pair;
    pair[0] = cell_line(psect, line);
    pair[1] = cell_line(psect, line + 1);
    return pair;
  endfunction

  function automatic void write_pair(input int psect, input int line, input ref_pair_t pair);
    cells[key(psect, line)]   = pair[0];
    cells[key(psect, line+1)] = pair[1];
  endfunction

  // Three flipped cells that the decoder cannot correct, in the check cells
  // only when asked, so that the data bits of the pair still read right.
  function automatic ref_pair_t spoiled(input ref_pair_t pair, input bit checks_only);
    ref_pair_t       code;
    ref_bch_result_t result;
    do begin
      code = pair;
      for (int flip = 0; flip < 3; flip++) begin
        code[flip%2][checks_only?$urandom_range(DATA_W, CODE_W-1) : $urandom_range(0, CODE_W-1)] ^=
            1'b1;
      end
      result = ref_bch_decode(code);
    end while (!result.uncorrectable);
    return code;
  endfunction

  function automatic void clear();
    cells.delete();
    program_log.delete();
    table_q             = '0;
    weak_erase_psect    = -1;
    decay_psect         = -1;
    decay_line          = -1;
    weak_psect          = -1;
    weak_line           = -1;
    decay_uncorrectable = 1'b0;
    spoil_psect         = -1;
    spoil_line          = -1;
    pair_reads          = 0;
    errors              = 0;
  endfunction

  function automatic void fault(input string message);
    errors++;
    $display("[%0t] ERROR pair bank stub: %s", $time, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Reads by pairs
  // ---------------------------------------------------------------------------
  typedef struct {
    longint          due;
    ref_bch_result_t result;
  } answer_t;

  answer_t answers[$];
  longint cycle = 0;

  assign rd.req_ready = store_ready && answers.size() < READ_CREDIT;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rd.rsp_valid <= 1'b0;
    if (!rst_n) begin
      answers.delete();
    end else begin
      if (answers.size() != 0 && answers[0].due <= cycle) begin
        answer_t answer;
        answer = answers.pop_front();
        rd.rsp_valid    <= 1'b1;
        rd.rsp_status   <= RSP_OK;
        rd.rsp_voted    <= answer.result.code[0] ^ answer.result.flip[0];
        rd.rsp_voted_hi <= answer.result.code[1] ^ answer.result.flip[1];
        rd.rsp_raw      <= answer.result.code[0] ^ answer.result.flip[0];
        rd.rsp_code     <= answer.result.code[0];
        rd.rsp_code_hi  <= answer.result.code[1];
        rd.rsp_data     <= answer.result.code[0][DATA_W-1:0];
        rd.rsp_data_hi  <= answer.result.code[1][DATA_W-1:0];
        rd.rsp_single   <= answer.result.corrected != '0;
        rd.rsp_double   <= answer.result.uncorrectable;
        rd.rsp_bits     <= CORR_BITS_W'(answer.result.corrected);
        rd.rsp_syndrome <= SYND_W'(answer.result.s1);
        rd.rsp_s3       <= SYND_W'(answer.result.s3);
      end
      if (rd.req_valid && rd.req_ready) begin
        answer_t answer;
        if (!rd.req_pair) fault($sformatf("single-line read of line %0d", rd.req_addr.line));
        if (rd.req_addr.line[0]) fault($sformatf("pair read at odd line %0d", rd.req_addr.line));
        if (rd.req_op != OP_READ) fault("request that is not a read");
        answer.due = cycle + READ_LATENCY;
        answer.result = ref_bch_decode(
            read_pair(int'(rd.req_addr.psect), int'({rd.req_addr.line[LINE_W-1:1], 1'b0})));
        answers.push_back(answer);
        pair_reads++;
        if (int'(rd.req_addr.psect) == spoil_psect && int'(rd.req_addr.line) == spoil_line) begin
          write_pair(spoil_psect, spoil_line, spoiled(read_pair(spoil_psect, spoil_line), 1'b0));
          spoil_psect = -1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Erase and pair programs
  // ---------------------------------------------------------------------------
  int         pe_left = 0;
  pe_status_e pe_result = PE_OK;

  assign pe.cmd_ready     = store_ready && pe_left == 0;
  assign pe.busy          = pe_left != 0;
  assign pe.pulses        = '0;
  assign pe.pulses_hi     = '0;
  assign pe.unverified    = '0;
  assign pe.unverified_hi = '0;

  function automatic pe_status_e run_command(input pe_op_e op, input maddr_t addr,
                                             input line_t data, input line_t data_hi);
    int        psect;
    int        line;
    ref_pair_t pair;
    ref_pair_t old;
    psect = int'(addr.psect);
    line  = int'(addr.line);
    if (op == PE_ERASE) begin
      if (psect == weak_erase_psect) return PE_EXHAUSTED;
      for (int index = 0; index < LINES; index++) begin
        if (cells.exists(key(psect, index))) cells.delete(key(psect, index));
      end
      return PE_OK;
    end
    if (op != PE_PROG) begin
      fault("command other than erase or program");
      return PE_OK;
    end
    if (line % 2 != 0) begin
      fault($sformatf("program at odd line %0d", line));
      return PE_ODD_LINE;
    end
    program_log.push_back('{psect: psect, line: line, data: data, data_hi: data_hi});
    pair = ref_bch_encode({data_hi, data});
    old  = read_pair(psect, line);
    if ((~old & pair) != '0) return PE_NOT_BLANK;
    if (psect == weak_psect && line == weak_line) return PE_EXHAUSTED;
    if (psect == decay_psect && line == decay_line) begin
      pair = decay_uncorrectable ? spoiled(pair, 1'b1) :
          ref_bch_encode({data_hi ^ line_t'(1), data});
    end
    write_pair(psect, line, pair);
    return PE_OK;
  endfunction

  always @(posedge clk) begin
    pe.done <= 1'b0;
    if (!rst_n) begin
      pe_left <= 0;
    end else if (pe_left != 0) begin
      pe_left <= pe_left - 1;
      if (pe_left == 1) begin
        pe.done   <= 1'b1;
        pe.status <= pe_result;
      end
    end else if (pe.cmd_valid && pe.cmd_ready) begin
      pe_result = run_command(pe.cmd_op, pe.cmd_addr, pe.cmd_data, pe.cmd_data_hi);
      pe_left <= PE_LATENCY;
    end
  end

  // ---------------------------------------------------------------------------
  // Record store, every write commits
  // ---------------------------------------------------------------------------
  int record_left = 0;
  int records = 0;

  assign rec.cmd_ready    = store_ready && record_left == 0;
  assign rec.ready        = store_ready;
  assign rec.busy         = record_left != 0;
  assign rec.table_       = table_q;
  assign rec.seq          = SEQ_W'(records);
  assign rec.next_slot    = '0;
  assign rec.boot_rewrite = 1'b0;
  assign rec.rec_error    = 1'b0;
  assign rec.active       = 1'b1;
  assign rec.error        = 1'b0;
  assign rec.mode_use     = MODE_BCH;
  assign rec.mode_store   = MODE_BCH;

  spare_table_t record_table;

  always @(posedge clk) begin
    rec.done      <= 1'b0;
    rec.committed <= 1'b0;
    if (!rst_n) begin
      record_left <= 0;
    end else if (record_left != 0) begin
      record_left <= record_left - 1;
      if (record_left == 1) begin
        rec.done      <= 1'b1;
        rec.committed <= 1'b1;
        table_q = record_table;
        records++;
      end
    end else if (rec.cmd_valid && rec.cmd_ready) begin
      record_table = rec.cmd_table;
      record_left <= RECORD_LATENCY;
    end
  end

endmodule
