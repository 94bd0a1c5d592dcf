// =============================================================================
// cbr_ref_scan.sv : reference model of the margin scan
// =============================================================================

package cbr_ref_scan_pkg;
  import cbr_pkg::*;
  import cbr_flash_dpi_pkg::*;
  import cbr_flash_scan_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants and records
  // ---------------------------------------------------------------------------
  localparam int CODE_VIRTUAL_HIGH = 256;
  localparam int CODE_VIRTUAL_LOW = -1;
  localparam int SCAN_CODES = 257;
  localparam int SIXTEENTHS = 16;

  typedef struct {
    bit  found;
    bit  at_nominal;
    bit  program_side;
    int  criterion;
    int  a;
    int  b;
    int  fail_a;
    int  fail_b;
    int  quotient;
    int  position;
    int  margin;
    real exact;
  } scan_edge_t;

  function automatic int edge_criterion(input int index);
    return (index == EDGE_P1 || index == EDGE_E1) ? 1 : 16;
  endfunction

  function automatic bit edge_program_side(input int index);
    return index == EDGE_P1 || index == EDGE_P16;
  endfunction

  function automatic string edge_name(input int index);
    case (index)
      EDGE_P1:  return "P1";
      EDGE_P16: return "P16";
      EDGE_E1:  return "E1";
      default:  return "E16";
    endcase
  endfunction

  // Edge position of a bracket in double precision, in steps.
  function automatic real interpolate(input int a, input int fail_a, input int fail_b,
                                      input int criterion, input bit program_side);
    real fraction;
    fraction = real'(criterion - fail_a) / real'(fail_b - fail_a);
    return program_side ? real'(a) + fraction : real'(a) - fraction;
  endfunction

  // A scanned edge against a reference edge of the same sector. Both must
  // agree on found, and a found edge must lie within the tolerance, given in
  // sixteenths of a step.
  function automatic bit edge_within(input bit seen_found, input int seen_position,
                                     input scan_edge_t reference, input int tolerance);
    int distance;
    if (seen_found != reference.found) return 1'b0;
    if (!seen_found) return 1'b1;
    distance = seen_position - reference.position;
    if (distance < 0) distance = -distance;
    return distance <= tolerance;
  endfunction

  // ---------------------------------------------------------------------------
  // Scan prediction of one sector
  // ---------------------------------------------------------------------------
  class cbr_scan_ref;

    cbr_ref_pkg::cbr_ref_model              model;

    int                                     bank;
    int                                     psect;
    int                                     nominal;
    ecc_mode_e                              mode                            = MODE_SECDED;

    // golden pass, by pairs in BCH mode
    bit                                     pairs;
    logic                      [CODE_W-1:0] expected          [     LINES];
    bit                                     uncorrectable;
    int                                     double_lines;
    int                                     first_double_line;
    int                                     single_lines;

    // noise-free counts at every code, 256 being the virtual end
    int                                     fail_program      [SCAN_CODES];
    int                                     fail_erase        [SCAN_CODES];

    // search and results
    int                                     visited           [         $];
    scan_edge_t                             edges             [SCAN_EDGES];
    int                                     side_passes       [         2];
    bit                                     weak_sector;

    function new(input cbr_ref_pkg::cbr_ref_model model_handle);
      model = model_handle;
    endfunction

    // =========================================================================
    // Golden pass and counts
    // =========================================================================
    // Expected cells are the noise-free nominal read of each line, decoded and
    // encoded again. A double error anywhere ends the scan. A main or spare
    // sector in BCH mode is decoded by pairs instead, each line expecting its
    // half of the corrected pair, and an uncorrectable pair counts once, at
    // line 2k.
    function void golden(input int bank_index, input int psect_index, input int nominal_code);
      cbr_ref_pkg::decode_t line_result;
      bank              = bank_index;
      psect             = psect_index;
      nominal           = nominal_code;
      uncorrectable     = 1'b0;
      double_lines      = 0;
      single_lines      = 0;
      first_double_line = -1;
      if ((pairs || mode == MODE_BCH) && psect < int'(PSECT_INFO_BASE)) begin
        golden_pairs();
        return;
      end
      for (int line = 0; line < LINES; line++) begin
        line_result    = model.decode(model.read_cells(bank, psect, line, nominal));
        expected[line] = model.encode(line_result.data);
        if (line_result.single) single_lines++;
        if (line_result.double_error) begin
          double_lines++;
          if (first_double_line < 0) first_double_line = line;
          uncorrectable = 1'b1;
        end
        fm_scan_expect(line, expected[line]);
      end
      fm_scan_profile(bank, psect);
      for (int code = 0; code < SCAN_CODES; code++) begin
        fail_program[code] = fm_scan_fail_program(code);
        fail_erase[code]   = fm_scan_fail_erase(code);
      end
    endfunction

    // Expected cells of both lines of a pair are the corrected pair in its
    // stored form. An uncorrectable pair counts once in double_lines.
    function void golden_pairs();
      cbr_ref_bch_pkg::ref_pair_t       pair;
      cbr_ref_bch_pkg::ref_bch_result_t pair_result;
      for (int line = 0; line < LINES; line += 2) begin
        pair[0]     = model.read_cells(bank, psect, line, nominal);
        pair[1]     = model.read_cells(bank, psect, line + 1, nominal);
        pair_result = cbr_ref_bch_pkg::ref_bch_decode(pair);
        for (int half = 0; half < 2; half++) expected[line+half] = pair_result.code[half];
        if (pair_result.corrected != 0) single_lines++;
        if (pair_result.uncorrectable) begin
          double_lines++;
          if (first_double_line < 0) first_double_line = line;
          uncorrectable = 1'b1;
        end
        for (int half = 0; half < 2; half++) fm_scan_expect(line + half, expected[line+half]);
      end
      fm_scan_profile(bank, psect);
      for (int code = 0; code < SCAN_CODES; code++) begin
        fail_program[code] = fm_scan_fail_program(code);
        fail_erase[code]   = fm_scan_fail_erase(code);
      end
    endfunction

    // Counts at one code from whole-line reads of the model, kept apart from
    // the profile so that each can check the other.
    function void count_by_reads(input int code, output int program_count, output int erase_count);
      logic [CODE_W-1:0] cells;
      program_count = 0;
      erase_count   = 0;
      for (int line = 0; line < LINES; line++) begin
        cells = model.read_cells(bank, psect, line, code);
        program_count += $countones(cells & ~expected[line]);
        erase_count += $countones(~cells & expected[line]);
      end
    endfunction

    function int fail_at(input bit program_side, input int code);
      return program_side ? fail_program[code] : fail_erase[code];
    endfunction

    // =========================================================================
    // Search
    // =========================================================================
    // Index 0 of a side is K = 1, index 1 is K = 16. Brackets hold the codes
    // lo < hi with the virtual ends -1 and 256.
    function void search_side(input bit program_side);
      int low          [2];
      int high         [2];
      bit at_nominal   [2];
      int criterion    [2];
      int passes;
      int widest;
      int widest_width;
      int code;
      int count;

      criterion[0] = 1;
      criterion[1] = 16;
      for (int k = 0; k < 2; k++) begin
        low[k]        = program_side ? nominal : CODE_VIRTUAL_LOW;
        high[k]       = program_side ? CODE_VIRTUAL_HIGH : nominal;
        at_nominal[k] = fail_at(program_side, nominal) >= criterion[k];
      end

      passes = 0;
      while (passes < SIDE_PASSES_MAX) begin
        widest       = -1;
        widest_width = 1;
        for (int k = 0; k < 2; k++) begin
          if (!at_nominal[k] && high[k] - low[k] > widest_width) begin
            widest       = k;
            widest_width = high[k] - low[k];
          end
        end
        if (widest < 0) break;

        code = (low[widest] + high[widest]) >>> 1;
        visited.push_back(code);
        count = fail_at(program_side, code);
        for (int k = 0; k < 2; k++) begin
          if (at_nominal[k]) continue;
          if (program_side) begin
            if (count >= criterion[k]) high[k] = code < high[k] ? code : high[k];
            else low[k] = code > low[k] ? code : low[k];
          end else begin
            if (count >= criterion[k]) low[k] = code > low[k] ? code : low[k];
            else high[k] = code < high[k] ? code : high[k];
          end
        end
        passes++;
      end
      side_passes[program_side?0 : 1] = passes;

      for (int k = 0; k < 2; k++) begin
        scan_edge_t result;
        int         index;
        index = program_side ? (k == 0 ? EDGE_P1 : EDGE_P16) : (k == 0 ? EDGE_E1 : EDGE_E16);
        result.program_side = program_side;
        result.criterion = criterion[k];
        result.at_nominal = at_nominal[k];
        result.found = 1'b0;
        result.a = -1;
        result.b = -1;
        result.fail_a = 0;
        result.fail_b = 0;
        result.quotient = 0;
        result.position = 0;
        result.margin = 0;
        result.exact = 0.0;
        if (at_nominal[k]) begin
          result.found    = 1'b1;
          result.position = SIXTEENTHS * nominal;
          result.exact    = real'(nominal);
        end else if (high[k] - low[k] == 1 && (program_side ? high[k] != CODE_VIRTUAL_HIGH
                                                            : low[k] != CODE_VIRTUAL_LOW)) begin
          result.found = 1'b1;
          result.a = program_side ? low[k] : high[k];
          result.b = program_side ? high[k] : low[k];
          result.fail_a = fail_at(program_side, result.a);
          result.fail_b = fail_at(program_side, result.b);
          result.quotient = (SIXTEENTHS * (criterion[k] - result.fail_a))
                          / (result.fail_b - result.fail_a);
          result.position = program_side ? SIXTEENTHS * result.a + result.quotient
                                         : SIXTEENTHS * result.a - result.quotient;
          result.margin   = program_side ? result.position - SIXTEENTHS * nominal
                                         : SIXTEENTHS * nominal - result.position;
          result.exact =
              interpolate(result.a, result.fail_a, result.fail_b, criterion[k], program_side);
        end
        edges[index] = result;
        check_bracket(result);
      end
    endfunction

    // The search must land on the bracket that the whole profile gives,
    // because the counts are monotonic without noise.
    function void check_bracket(input scan_edge_t result);
      int exact_a;
      exact_a = -1;
      if (result.at_nominal) return;
      if (result.program_side) begin
        for (int code = nominal; code < CODE_VIRTUAL_HIGH - 1; code++) begin
          if (fail_program[code] < result.criterion && fail_program[code+1] >= result.criterion) begin
            exact_a = code;
          end
        end
      end else begin
        for (int code = nominal; code > 0; code--) begin
          if (fail_erase[code] < result.criterion && fail_erase[code-1] >= result.criterion) begin
            exact_a = code;
          end
        end
      end
      if (result.found ? exact_a != result.a : exact_a >= 0) begin
        $error("scan reference: search bracket %0d differs from the profile's %0d", result.a,
               exact_a);
      end
    endfunction

    // =========================================================================
    // Whole scan
    // =========================================================================
    function void predict(input int bank_index, input int psect_index, input int nominal_code,
                          input int limit_program = 128, input int limit_erase = 128);
      golden(bank_index, psect_index, nominal_code);
      visited.delete();
      visited.push_back(nominal);
      weak_sector = 1'b0;
      if (uncorrectable) return;
      search_side(1'b1);
      search_side(1'b0);
      for (int index = 0; index < SCAN_EDGES; index++) begin
        if (edges[index].found && edges[index].margin < (edge_program_side(
                index
            ) ? limit_program : limit_erase)) begin
          weak_sector = 1'b1;
        end
      end
    endfunction

    function int log_count();
      return visited.size();
    endfunction

    function scan_log_entry_t log_entry(input int index);
      scan_log_entry_t entry;
      entry.code         = ref_t'(visited[index]);
      entry.fail_program = fail_count_t'(fail_program[visited[index]]);
      entry.fail_erase   = fail_count_t'(fail_erase[visited[index]]);
      return entry;
    endfunction

    function string summary();
      string text;
      text = $sformatf(
          "bank %0d psect %0d nominal %0d F_P %0d F_E %0d passes %0d+%0d weak %0d",
          bank,
          psect,
          nominal,
          fail_program[nominal],
          fail_erase[nominal],
          side_passes[0],
          side_passes[1],
          weak_sector
      );
      for (int index = 0; index < SCAN_EDGES; index++) begin
        text = {
          text,
          $sformatf(
              " %s=%s",
              edge_name(
                  index
              ),
              !edges[index].found ? "none" : edges[index].at_nominal ? "nominal" : $sformatf(
                  "%0d/16(a %0d F %0d..%0d)",
                  edges[index].position,
                  edges[index].a,
                  edges[index].fail_a,
                  edges[index].fail_b
              )
          )
        };
      end
      return text;
    endfunction

  endclass

endpackage
