// =============================================================================
// cbr_rec_trim_scan.sv : boot read and vote of one trim area
// =============================================================================

module cbr_rec_trim_scan
  import cbr_pkg::*, cbr_ecc_pkg::CRC_W;
(
    input logic clk,
    input logic rst_n,

    // pass control
    input  logic start,
    input  logic sector,
    output logic done,

    // bank reads
    output logic      req_valid,
    input  logic      req_ready,
    output maddr_t    req_addr,
    output logic      req_blank,
    input  logic      rsp_valid,
    input  bank_rsp_e rsp_status,
    input  codeword_t rsp_voted,
    input  line_t     rsp_data,

    // shared trim CRC
    output logic                         crc_valid,
    output logic [TRIM_WORD_W-CRC_W-1:0] crc_body,
    input  logic                         crc_out_valid,
    input  logic [            CRC_W-1:0] crc_out,

    // result of the pass
    output logic                    found,
    output logic                    written,
    output logic        [SEQ_W-1:0] seq,
    output trim_table_t             table_
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned AREA_LINES = RECORD_COPIES * TRIM_AREA_LINES;
  localparam int unsigned THIRD_LINE = (RECORD_COPIES - 1) * TRIM_AREA_LINES;
  localparam int unsigned INDEX_W = 4;
  localparam logic [INDEX_W-1:0] INDEX_BLANK = INDEX_W'(AREA_LINES);
  localparam logic [INDEX_W-1:0] INDEX_THIRD = INDEX_W'(AREA_LINES + THIRD_LINE);
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(2 * AREA_LINES - 1);
  localparam int unsigned ENTRY_W = $bits(trim_entry_t);

  typedef logic [TRIM_WORD_W-1:0] word_t;

  typedef enum logic [2:0] {
    TS_IDLE,
    TS_READ,
    TS_VOTE,
    TS_CHECK,
    TS_CRC_WAIT
  } trim_scan_e;

  function automatic trim_table_t word_table(input word_t word);
    trim_table_t result;
    for (int band = 0; band < BANDS; band++) begin
      result[band] = word[TRIM_TABLE_LSB+TRIM_ENTRY_W*band+1+:ENTRY_W];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  trim_scan_e                  state_q;
  logic                        sector_q;
  logic       [   INDEX_W-1:0] issue_q;
  logic       [   INDEX_W-1:0] resp_q;
  line_t      [AREA_LINES-1:0] lines_q;
  word_t                       voted_q;
  logic                        type_ok_q;
  logic                        table_ok_q;
  logic                        third_written_q;
  logic                        area_written_q;

  // ---------------------------------------------------------------------------
  // Read requests, lines in address order, then all six again for blank
  // ---------------------------------------------------------------------------
  // A word is taken only once its third copy has been started, so the first
  // two are whole. Any line that is not blank marks an area that the boot
  // must settle.
  logic                        issue_blank;
  logic                        resp_blank;
  logic                        line_blank;

  assign issue_blank = (issue_q >= INDEX_BLANK);
  assign resp_blank = (resp_q >= INDEX_BLANK);
  assign line_blank = (&rsp_voted) && (rsp_status == RSP_OK);
  assign req_valid = (state_q == TS_READ) && (issue_q <= INDEX_LAST);
  assign req_blank = issue_blank;
  assign req_addr.psect = PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(sector_q);
  assign req_addr.line  = issue_blank ?
      LINE_W'(TRIM_AREA_LINE) + LINE_W'(issue_q - INDEX_BLANK) :
      LINE_W'(TRIM_AREA_LINE) + LINE_W'(issue_q);

  // ---------------------------------------------------------------------------
  // Vote of the three words, first line on top
  // ---------------------------------------------------------------------------
  word_t [RECORD_COPIES-1:0] copy_word;
  word_t                     voted;

  always_comb begin
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      copy_word[copy] = {lines_q[2*copy], lines_q[2*copy+1]};
    end
  end

  assign voted = (copy_word[0] & copy_word[1]) | (copy_word[0] & copy_word[2]) |
                 (copy_word[1] & copy_word[2]);

  assign crc_valid = (state_q == TS_CHECK);
  assign crc_body = voted_q[TRIM_WORD_W-1:CRC_W];

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= TS_IDLE;
      sector_q        <= 1'b0;
      issue_q         <= '0;
      resp_q          <= '0;
      type_ok_q       <= 1'b0;
      table_ok_q      <= 1'b0;
      third_written_q <= 1'b0;
      area_written_q  <= 1'b0;
      found           <= 1'b0;
      written         <= 1'b0;
      seq             <= '0;
      table_          <= '0;
      done            <= 1'b0;
    end else begin
      done <= 1'b0;

      if (req_valid && req_ready) issue_q <= issue_q + 1'b1;

      unique case (state_q)
        TS_IDLE: begin
          if (start) begin
            sector_q        <= sector;
            issue_q         <= '0;
            resp_q          <= '0;
            third_written_q <= 1'b0;
            area_written_q  <= 1'b0;
            found           <= 1'b0;
            written         <= 1'b0;
            seq             <= '0;
            table_          <= '0;
            state_q         <= TS_READ;
          end
        end

        TS_READ: begin
          if (rsp_valid) begin
            resp_q <= resp_q + 1'b1;
            if (resp_blank && !line_blank) area_written_q <= 1'b1;
            if (resp_q >= INDEX_THIRD && !line_blank) third_written_q <= 1'b1;
            if (resp_q == INDEX_LAST) state_q <= TS_VOTE;
          end
        end

        TS_VOTE: begin
          state_q <= TS_CHECK;
        end

        // type and table rules checked beside the CRC
        TS_CHECK: begin
          type_ok_q  <= (voted_q[TRIM_WORD_W-1-:4] == TRIM_TYPE);
          table_ok_q <= trim_table_ok(word_table(voted_q));
          state_q    <= TS_CRC_WAIT;
        end

        TS_CRC_WAIT: begin
          if (crc_out_valid) begin
            found <= type_ok_q && table_ok_q && third_written_q && (crc_out == voted_q[CRC_W-1:0]);
            written <= area_written_q;
            seq <= voted_q[TRIM_WORD_W-5-:SEQ_W];
            table_ <= word_table(voted_q);
            done <= 1'b1;
            state_q <= TS_IDLE;
          end
        end

        default: state_q <= TS_IDLE;
      endcase
    end
  end

  // Line data and vote, used only under the pass state. A line read with an
  // error votes with its data as returned, as a record copy does.
  always_ff @(posedge clk) begin
    if (state_q == TS_READ && rsp_valid && !resp_blank) lines_q[resp_q] <= rsp_data;
    if (state_q == TS_VOTE) voted_q <= voted;
  end

endmodule
