// =============================================================================
// cbr_rec_writer.sv : record append and log compaction sequencer
// =============================================================================

module cbr_rec_writer
  import cbr_pkg::*, cbr_ecc_pkg::CRC_W;
#(
    parameter int unsigned SLOTS = LOG_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // write request, sampled at start
    input logic                     start,
    input logic                     compact,
    input logic                     erase_ok,
    input logic                     skip_seq,
    input logic                     clear,
    input logic                     sector,
    input logic         [ SLOT_W:0] slot,
    input logic         [SEQ_W-1:0] seq,
    input spare_table_t             table_,
    input ecc_mode_e                mode,
    input logic                     trim_valid,
    input trim_table_t              trim_table,

    // outcome, one cycle
    output logic              done,
    output logic              committed,
    output logic              erased,
    output logic              commit_sector,
    output logic [SLOT_W-1:0] commit_slot,
    output logic [ SEQ_W-1:0] commit_seq,

    // a slot of the active sector given up, with the next slot
    output logic            abandon,
    output logic [SLOT_W:0] abandon_next,


    // shared CRC units
    output logic                         crc_valid,
    output logic [     DATA_W-CRC_W-1:0] crc_body,
    input  logic                         crc_out_valid,
    input  logic [            CRC_W-1:0] crc_out,
    output logic                         trim_crc_valid,
    output logic [TRIM_WORD_W-CRC_W-1:0] trim_crc_body,
    input  logic                         trim_crc_out_valid,
    input  logic [            CRC_W-1:0] trim_crc_out,

    // program and erase engine
    output logic       pe_cmd_valid,
    input  logic       pe_cmd_ready,
    output pe_op_e     pe_cmd_op,
    output maddr_t     pe_cmd_addr,
    output line_t      pe_cmd_data,
    input  logic       pe_done,
    input  pe_status_e pe_status
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned COPY_W = 2;
  localparam int unsigned INDEX_W = 3;
  localparam logic [SLOT_W:0] SLOT_NONE = (SLOT_W + 1)'(SLOTS);
  localparam logic [COPY_W-1:0] COPY_LAST = COPY_W'(RECORD_COPIES - 1);
  localparam logic [INDEX_W-1:0] TRIM_LAST = INDEX_W'(RECORD_COPIES * TRIM_AREA_LINES - 1);

  typedef enum logic [3:0] {
    WR_IDLE,
    WR_CRC,
    WR_CRC_WAIT,
    WR_PROGRAM,
    WR_PROGRAM_WAIT,
    WR_ERASE,
    WR_ERASE_WAIT,
    WR_TRIM_CRC,
    WR_TRIM_CRC_WAIT,
    WR_TRIM_PROGRAM,
    WR_TRIM_WAIT
  } write_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  write_e                               state_q;
  logic                                 sector_q;
  logic                                 compact_q;
  logic                                 forced_q;
  logic                                 full_q;
  logic                                 clear_q;
  logic         [             SLOT_W:0] slot_q;
  logic         [           COPY_W-1:0] copy_q;
  logic         [            SEQ_W-1:0] seq_q;
  spare_table_t                         table_q;
  ecc_mode_e                            mode_q;
  logic         [            CRC_W-1:0] crc_q;
  logic                                 trim_valid_q;
  trim_table_t                          trim_table_q;
  logic         [            CRC_W-1:0] trim_crc_q;
  logic         [          INDEX_W-1:0] trim_line_q;

  // ---------------------------------------------------------------------------
  // Record and trim words
  // ---------------------------------------------------------------------------
  logic         [                  3:0] record_type;
  logic         [     DATA_W-CRC_W-1:0] record_body;
  logic         [TRIM_WORD_W-CRC_W-1:0] trim_word_body;
  logic         [      TRIM_WORD_W-1:0] trim_word;

  assign record_type    = (mode_q == MODE_BCH) ? RECORD_TYPE_BCH : RECORD_TYPE;
  assign record_body    = {record_type, seq_q, table_q};
  assign trim_word_body = trim_body(seq_q, trim_table_q);
  assign trim_word      = {trim_word_body, trim_crc_q};

  assign crc_valid      = (state_q == WR_CRC);
  assign crc_body       = record_body;
  assign trim_crc_valid = (state_q == WR_TRIM_CRC);
  assign trim_crc_body  = trim_word_body;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic   target;
  maddr_t record_addr;
  maddr_t trim_addr;
  maddr_t erase_addr;

  assign target            = sector_q ^ compact_q;
  assign record_addr.psect = PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(target);
  assign record_addr.line  = LINE_W'(copy_q) * LINE_W'(LOG_SLOTS) + LINE_W'(slot_q[SLOT_W-1:0]);
  assign trim_addr.psect   = PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(target);
  assign trim_addr.line    = LINE_W'(TRIM_AREA_LINE) + LINE_W'(trim_line_q);
  assign erase_addr.psect  = PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(target);
  assign erase_addr.line   = '0;

  always_comb begin
    pe_cmd_valid = 1'b0;
    pe_cmd_op    = PE_PROG;
    pe_cmd_addr  = record_addr;
    pe_cmd_data  = {record_body, crc_q};
    unique case (state_q)
      WR_PROGRAM: begin
        pe_cmd_valid = 1'b1;
      end
      WR_ERASE: begin
        pe_cmd_valid = 1'b1;
        pe_cmd_op    = PE_ERASE;
        pe_cmd_addr  = erase_addr;
        pe_cmd_data  = '1;
      end
      WR_TRIM_PROGRAM: begin
        pe_cmd_valid = 1'b1;
        pe_cmd_addr  = trim_addr;
        pe_cmd_data  = trim_line_q[0] ? trim_word[DATA_W-1:0] : trim_word[TRIM_WORD_W-1:DATA_W];
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic pe_ok;

  assign pe_ok = (pe_status == PE_OK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= WR_IDLE;
      sector_q      <= 1'b0;
      compact_q     <= 1'b0;
      forced_q      <= 1'b0;
      full_q        <= 1'b0;
      clear_q       <= 1'b0;
      slot_q        <= '0;
      copy_q        <= '0;
      seq_q         <= '0;
      table_q       <= '0;
      mode_q        <= MODE_SECDED;
      crc_q         <= '0;
      trim_valid_q  <= 1'b0;
      trim_table_q  <= '0;
      trim_crc_q    <= '0;
      trim_line_q   <= '0;
      done          <= 1'b0;
      committed     <= 1'b0;
      erased        <= 1'b0;
      commit_sector <= 1'b0;
      commit_slot   <= '0;
      commit_seq    <= '0;
      abandon       <= 1'b0;
      abandon_next  <= '0;
    end else begin
      done      <= 1'b0;
      committed <= 1'b0;
      erased    <= 1'b0;
      abandon   <= 1'b0;

      unique case (state_q)
        WR_IDLE: begin
          if (start) begin
            sector_q     <= sector;
            compact_q    <= 1'b0;
            forced_q     <= compact;
            full_q       <= 1'b0;
            clear_q      <= clear;
            slot_q       <= slot;
            copy_q       <= '0;
            seq_q        <= seq;
            table_q      <= table_;
            mode_q       <= mode;
            trim_valid_q <= trim_valid;
            trim_table_q <= trim_table;
            if (clear) begin
              compact_q <= 1'b1;
              state_q   <= WR_ERASE;
            end else begin
              state_q <= WR_CRC;
            end
          end
        end

        // the record body is fixed for the whole write
        WR_CRC: begin
          state_q <= WR_CRC_WAIT;
        end

        WR_CRC_WAIT: begin
          if (crc_out_valid) begin
            crc_q <= crc_out;
            if ((forced_q || full_q || slot_q == SLOT_NONE) && !erase_ok) begin
              done    <= 1'b1;
              state_q <= WR_IDLE;
            end else if (skip_seq && !full_q && slot_q == SLOT_NONE) begin
              full_q  <= 1'b1;
              seq_q   <= seq_q + 1'b1;
              state_q <= WR_CRC;
            end else if (forced_q || full_q || slot_q == SLOT_NONE) begin
              compact_q <= 1'b1;
              state_q   <= WR_ERASE;
            end else begin
              state_q <= WR_PROGRAM;
            end
          end
        end

        WR_PROGRAM: begin
          if (pe_cmd_ready) state_q <= WR_PROGRAM_WAIT;
        end

        // A failed copy gives up the slot. Past the last slot of the active
        // sector the write compacts, past the last of the new sector it fails.
        // Without erase_ok no record of the active sector is sure to be
        // accepted on every boot, and the erase would remove the older
        // records that stand in for it, so the write fails instead. A write
        // that compacts after giving up a slot, and a boot rewrite that
        // compacts, take the next number but one, because a record with the
        // next number may stay readable in the old sector.
        WR_PROGRAM_WAIT: begin
          if (pe_done) begin
            if (pe_ok) begin
              if (copy_q == COPY_LAST) begin
                done          <= 1'b1;
                committed     <= 1'b1;
                commit_sector <= target;
                commit_slot   <= slot_q[SLOT_W-1:0];
                commit_seq    <= seq_q;
                state_q       <= WR_IDLE;
              end else begin
                copy_q  <= copy_q + 1'b1;
                state_q <= WR_PROGRAM;
              end
            end else begin
              copy_q <= '0;
              slot_q <= slot_q + 1'b1;
              if (!compact_q) begin
                abandon      <= 1'b1;
                abandon_next <= slot_q + 1'b1;
              end
              if (slot_q + 1'b1 != SLOT_NONE) begin
                state_q <= WR_PROGRAM;
              end else if (compact_q || !erase_ok) begin
                done    <= 1'b1;
                state_q <= WR_IDLE;
              end else begin
                full_q  <= 1'b1;
                seq_q   <= seq_q + 1'b1;
                state_q <= WR_CRC;
              end
            end
          end
        end

        // Erase of the other sector, with verify. A clear ends after it.
        WR_ERASE: begin
          if (pe_cmd_ready) state_q <= WR_ERASE_WAIT;
        end

        WR_ERASE_WAIT: begin
          if (pe_done) begin
            slot_q <= '0;
            copy_q <= '0;
            erased <= pe_ok;
            if (!pe_ok || clear_q) begin
              done    <= 1'b1;
              state_q <= WR_IDLE;
            end else if (trim_valid_q) begin
              state_q <= WR_TRIM_CRC;
            end else begin
              state_q <= WR_PROGRAM;
            end
          end
        end

        WR_TRIM_CRC: begin
          state_q <= WR_TRIM_CRC_WAIT;
        end

        WR_TRIM_CRC_WAIT: begin
          if (trim_crc_out_valid) begin
            trim_crc_q  <= trim_crc_out;
            trim_line_q <= '0;
            state_q     <= WR_TRIM_PROGRAM;
          end
        end

        WR_TRIM_PROGRAM: begin
          if (pe_cmd_ready) state_q <= WR_TRIM_WAIT;
        end

        WR_TRIM_WAIT: begin
          if (pe_done) begin
            if (!pe_ok) begin
              done    <= 1'b1;
              state_q <= WR_IDLE;
            end else if (trim_line_q == TRIM_LAST) begin
              state_q <= WR_PROGRAM;
            end else begin
              trim_line_q <= trim_line_q + 1'b1;
              state_q     <= WR_TRIM_PROGRAM;
            end
          end
        end

        default: state_q <= WR_IDLE;
      endcase
    end
  end

endmodule
