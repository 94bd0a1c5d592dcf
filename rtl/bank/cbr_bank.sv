// =============================================================================
// cbr_bank.sv : one flash bank's datapath and program-erase engine
// =============================================================================

module cbr_bank
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic ready,
    input logic code_pending,
    input logic swap_invalidate,
    input logic rec_hold,
    input logic repair_hold,
    input ecc_mode_e mode,

    cbr_macro_if.seq macro,
    cbr_host_if.bank host,

    cbr_bank_if.arb rec_rd,
    cbr_bank_if.arb repair_rd,
    cbr_bank_if.arb bist_rd,
    cbr_bank_if.arb test_rd,

    cbr_pe_if.engine rec_pe,
    cbr_pe_if.engine repair_pe,
    cbr_pe_if.engine user_pe,

    // erase of a sector ended OK, for its read-disturb counter
    output logic               erase_ok,
    output logic [PSECT_W-1:0] erase_psect
);

  localparam int unsigned TAG_W = 8;
  localparam int unsigned PAIR_TAG_W = 5;

  // ---------------------------------------------------------------------------
  // Program and erase command mux
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PE_FROM_REC,
    PE_FROM_REPAIR,
    PE_FROM_USER
  } pe_issuer_e;

  cbr_pe_if pe_cmd ();
  cbr_bank_if pe_rd ();

  pe_issuer_e pe_select;
  pe_issuer_e pe_owner_q;
  logic       hv_hold;

  always_comb begin
    if (rec_pe.cmd_valid) begin
      pe_select = PE_FROM_REC;
    end else if (repair_pe.cmd_valid) begin
      pe_select = PE_FROM_REPAIR;
    end else begin
      pe_select = PE_FROM_USER;
    end
  end

  always_comb begin
    unique case (pe_select)
      PE_FROM_REC: begin
        pe_cmd.cmd_valid       = rec_pe.cmd_valid;
        pe_cmd.cmd_op          = rec_pe.cmd_op;
        pe_cmd.cmd_addr        = rec_pe.cmd_addr;
        pe_cmd.cmd_data        = rec_pe.cmd_data;
        pe_cmd.cmd_data_hi     = rec_pe.cmd_data_hi;
        pe_cmd.cmd_lsect_valid = rec_pe.cmd_lsect_valid;
        pe_cmd.cmd_lsect       = rec_pe.cmd_lsect;
      end
      PE_FROM_REPAIR: begin
        pe_cmd.cmd_valid       = repair_pe.cmd_valid;
        pe_cmd.cmd_op          = repair_pe.cmd_op;
        pe_cmd.cmd_addr        = repair_pe.cmd_addr;
        pe_cmd.cmd_data        = repair_pe.cmd_data;
        pe_cmd.cmd_data_hi     = repair_pe.cmd_data_hi;
        pe_cmd.cmd_lsect_valid = repair_pe.cmd_lsect_valid;
        pe_cmd.cmd_lsect       = repair_pe.cmd_lsect;
      end
      default: begin
        pe_cmd.cmd_valid       = user_pe.cmd_valid;
        pe_cmd.cmd_op          = user_pe.cmd_op;
        pe_cmd.cmd_addr        = user_pe.cmd_addr;
        pe_cmd.cmd_data        = user_pe.cmd_data;
        pe_cmd.cmd_data_hi     = user_pe.cmd_data_hi;
        pe_cmd.cmd_lsect_valid = user_pe.cmd_lsect_valid;
        pe_cmd.cmd_lsect       = user_pe.cmd_lsect;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pe_owner_q <= PE_FROM_USER;
    end else if (pe_cmd.cmd_valid && pe_cmd.cmd_ready) begin
      pe_owner_q <= pe_select;
    end
  end

  // handshake to the selected issuer, results to the accepted one
  assign rec_pe.cmd_ready        = pe_cmd.cmd_ready & (pe_select == PE_FROM_REC);
  assign repair_pe.cmd_ready     = pe_cmd.cmd_ready & (pe_select == PE_FROM_REPAIR);
  assign user_pe.cmd_ready       = pe_cmd.cmd_ready & (pe_select == PE_FROM_USER);

  assign rec_pe.busy             = pe_cmd.busy & (pe_owner_q == PE_FROM_REC);
  assign rec_pe.done             = pe_cmd.done & (pe_owner_q == PE_FROM_REC);
  assign rec_pe.status           = pe_cmd.status;
  assign rec_pe.pulses           = pe_cmd.pulses;
  assign rec_pe.pulses_hi        = pe_cmd.pulses_hi;
  assign rec_pe.unverified       = pe_cmd.unverified;
  assign rec_pe.unverified_hi    = pe_cmd.unverified_hi;

  assign repair_pe.busy          = pe_cmd.busy & (pe_owner_q == PE_FROM_REPAIR);
  assign repair_pe.done          = pe_cmd.done & (pe_owner_q == PE_FROM_REPAIR);
  assign repair_pe.status        = pe_cmd.status;
  assign repair_pe.pulses        = pe_cmd.pulses;
  assign repair_pe.pulses_hi     = pe_cmd.pulses_hi;
  assign repair_pe.unverified    = pe_cmd.unverified;
  assign repair_pe.unverified_hi = pe_cmd.unverified_hi;

  assign user_pe.busy            = pe_cmd.busy & (pe_owner_q == PE_FROM_USER);
  assign user_pe.done            = pe_cmd.done & (pe_owner_q == PE_FROM_USER);
  assign user_pe.status          = pe_cmd.status;
  assign user_pe.pulses          = pe_cmd.pulses;
  assign user_pe.pulses_hi       = pe_cmd.pulses_hi;
  assign user_pe.unverified      = pe_cmd.unverified;
  assign user_pe.unverified_hi   = pe_cmd.unverified_hi;

  // ---------------------------------------------------------------------------
  // Codes of record writes and relocations
  // ---------------------------------------------------------------------------
  // A record write or relocation keeps the codes in force in the first cycle
  // of its hold, which are the codes after its start edge, for every program
  // and erase it issues. A band change on the start edge is taken.
  typedef struct packed {
    ref_t nominal_ref;
    ref_t pv_offset;
    ref_t ev_offset;
  } op_codes_t;

  op_codes_t rec_codes_q;
  op_codes_t repair_codes_q;
  logic      rec_hold_q;
  logic      repair_hold_q;
  op_codes_t live_codes;
  cfg_t      pe_cfg;

  assign live_codes = '{
          nominal_ref: cfg.nominal_ref,
          pv_offset: cfg.pv_offset,
          ev_offset: cfg.ev_offset
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_hold_q     <= 1'b0;
      repair_hold_q  <= 1'b0;
      rec_codes_q    <= '0;
      repair_codes_q <= '0;
    end else begin
      rec_hold_q    <= rec_hold;
      repair_hold_q <= repair_hold;
      if (rec_hold && !rec_hold_q) rec_codes_q <= live_codes;
      if (repair_hold && !repair_hold_q) repair_codes_q <= live_codes;
    end
  end

  always_comb begin
    pe_cfg = cfg;
    if (pe_select == PE_FROM_REC && rec_hold_q) begin
      pe_cfg.nominal_ref = rec_codes_q.nominal_ref;
      pe_cfg.pv_offset   = rec_codes_q.pv_offset;
      pe_cfg.ev_offset   = rec_codes_q.ev_offset;
    end else if (pe_select == PE_FROM_REPAIR && repair_hold_q) begin
      pe_cfg.nominal_ref = repair_codes_q.nominal_ref;
      pe_cfg.pv_offset   = repair_codes_q.pv_offset;
      pe_cfg.ev_offset   = repair_codes_q.ev_offset;
    end
  end

  cbr_pe_engine #(
      .BANK_ID(BANK_ID)
  ) u_pe_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (pe_cfg),
      .mode       (mode),
      .cmd        (pe_cmd),
      .rd         (pe_rd),
      .hv_hold    (hv_hold),
      .erase_ok   (erase_ok),
      .erase_psect(erase_psect)
  );

  // ---------------------------------------------------------------------------
  // Arbiter, sense reference and macro sequencer
  // ---------------------------------------------------------------------------
  ref_t                         ref_code;
  logic                         settled;
  logic                         settled_next;
  logic                         settling;
  logic                         settle_timeout;
  logic                         settle_done;
  logic                         code_change;
  ref_t                         code_next;

  logic                         rd_busy;
  logic                         rd_busy_next;
  logic                         capture_now;
  logic                         cap_valid;
  codeword_t                    capture;
  logic                         pulse_idle;
  logic                         pulse_idle_next;
  logic                         suspended;
  logic                         hv_up;
  logic                         hv_fail;
  logic                         pulse_done;
  bank_rsp_e                    pulse_status;
  logic                         pulse_began;
  logic                         rd_issue;
  maddr_t                       rd_addr;
  logic                         pulse_start;
  logic                         pulse_erase;
  maddr_t                       pulse_addr;
  codeword_t                    pulse_mask;
  logic                         host_pending;
  logic                         pair_busy;
  maddr_t                       fast_addr;
  logic                         hv_want;
  logic                         hv_want_erase;
  logic                         invalidate;

  logic                         dec_in_valid;
  codeword_t                    dec_in_code;
  logic       [      TAG_W-1:0] dec_in_tag;
  logic       [     SYND_W-1:0] dec_s1_syndrome;
  logic                         dec_s1_single;
  logic                         dec_s1_double;
  logic                         dec_out_valid;
  line_t                        dec_out_data;
  codeword_t                    dec_out_code;
  codeword_t                    dec_out_flip;
  logic                         dec_out_single;
  logic                         dec_out_double;
  logic       [     SYND_W-1:0] dec_out_syndrome;
  logic       [      TAG_W-1:0] dec_out_tag;

  logic                         pair_in_valid;
  logic                         pair_in_second;
  logic       [ PAIR_TAG_W-1:0] pair_in_tag;
  logic                         pair_out_valid;
  pair_code_t                   pair_out_code;
  pair_code_t                   pair_out_flip;
  pair_code_t                   pair_out_read;
  pair_code_t                   pair_out_roots;
  logic                         pair_out_fix;
  logic       [CORR_BITS_W-1:0] pair_out_bits;
  logic                         pair_out_uncorrectable;
  gf_t                          pair_out_s1;
  gf_t                          pair_out_s3;
  logic       [ PAIR_TAG_W-1:0] pair_out_tag;

  logic                         pair_rsp_valid_q;
  logic       [ PAIR_TAG_W-1:0] pair_rsp_tag_q;
  pair_code_t                   pair_rsp_read_q;
  pair_code_t                   pair_rsp_roots_q;
  logic                         pair_rsp_fix_q;
  logic       [CORR_BITS_W-1:0] pair_rsp_bits_q;
  logic                         pair_rsp_uncorrectable_q;
  gf_t                          pair_rsp_s1_q;
  gf_t                          pair_rsp_s3_q;

  // the line buffers drop on every pulse start and resume, and on a CAM swap
  assign invalidate = pulse_began | swap_invalidate;

  cbr_bank_arb #(
      .TAG_W(TAG_W)
  ) u_bank_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .ready                 (ready),
      .code_pending          (code_pending),
      .mode                  (mode),
      .host                  (host),
      .pe_rd                 (pe_rd),
      .rec_rd                (rec_rd),
      .repair_rd             (repair_rd),
      .bist_rd               (bist_rd),
      .test_rd               (test_rd),
      .invalidate            (invalidate),
      .ref_code              (ref_code),
      .settled               (settled),
      .settled_next          (settled_next),
      .settling              (settling),
      .settle_timeout        (settle_timeout),
      .code_change           (code_change),
      .code_next             (code_next),
      .rd_busy               (rd_busy),
      .rd_busy_next          (rd_busy_next),
      .capture_now           (capture_now),
      .cap_valid             (cap_valid),
      .capture               (capture),
      .pulse_idle            (pulse_idle),
      .pulse_idle_next       (pulse_idle_next),
      .suspended             (suspended),
      .hv_up                 (hv_up),
      .hv_fail               (hv_fail),
      .pulse_done            (pulse_done),
      .pulse_status          (pulse_status),
      .rd_issue              (rd_issue),
      .rd_addr               (rd_addr),
      .pulse_start           (pulse_start),
      .pulse_erase           (pulse_erase),
      .pulse_addr            (pulse_addr),
      .pulse_mask            (pulse_mask),
      .host_pending          (host_pending),
      .pair_busy             (pair_busy),
      .fast_addr             (fast_addr),
      .hv_want               (hv_want),
      .hv_want_erase         (hv_want_erase),
      .dec_in_valid          (dec_in_valid),
      .dec_in_code           (dec_in_code),
      .dec_in_tag            (dec_in_tag),
      .dec_s1_syndrome       (dec_s1_syndrome),
      .dec_s1_single         (dec_s1_single),
      .dec_s1_double         (dec_s1_double),
      .dec_out_valid         (dec_out_valid),
      .dec_out_data          (dec_out_data),
      .dec_out_code          (dec_out_code),
      .dec_out_flip          (dec_out_flip),
      .dec_out_single        (dec_out_single),
      .dec_out_double        (dec_out_double),
      .dec_out_syndrome      (dec_out_syndrome),
      .dec_out_tag           (dec_out_tag),
      .pair_in_valid         (pair_in_valid),
      .pair_in_second        (pair_in_second),
      .pair_in_tag           (pair_in_tag),
      .pair_out_valid        (pair_out_valid),
      .pair_out_tag          (pair_out_tag),
      .pair_out_bits         (pair_out_bits),
      .pair_out_uncorrectable(pair_out_uncorrectable),
      .pair_out_s1           (pair_out_s1),
      .pair_out_s3           (pair_out_s3),
      .pair_rsp_valid        (pair_rsp_valid_q),
      .pair_rsp_tag          (pair_rsp_tag_q),
      .pair_rsp_read         (pair_rsp_read_q),
      .pair_rsp_roots        (pair_rsp_roots_q),
      .pair_rsp_fix          (pair_rsp_fix_q),
      .pair_rsp_bits         (pair_rsp_bits_q),
      .pair_rsp_uncorrectable(pair_rsp_uncorrectable_q),
      .pair_rsp_s1           (pair_rsp_s1_q),
      .pair_rsp_s3           (pair_rsp_s3_q)
  );

  cbr_sense_ref u_sense_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .settle_done (settle_done),
      .change      (code_change),
      .change_code (code_next),
      .ref_code    (ref_code),
      .settled     (settled),
      .settled_next(settled_next),
      .settling    (settling),
      .timeout     (settle_timeout)
  );

  cbr_macro_seq u_macro_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .macro          (macro),
      .ref_code       (ref_code),
      .settle_done    (settle_done),
      .fast_strobe    (host.fast_strobe),
      .fast_addr      (fast_addr),
      .rd_issue       (rd_issue),
      .rd_addr        (rd_addr),
      .pulse_start    (pulse_start),
      .pulse_erase    (pulse_erase),
      .pulse_addr     (pulse_addr),
      .pulse_mask     (pulse_mask),
      .host_pending   (host_pending | pair_busy),
      .hv_hold        (hv_hold),
      .hv_want        (hv_want),
      .hv_want_erase  (hv_want_erase),
      .rd_busy        (rd_busy),
      .rd_busy_next   (rd_busy_next),
      .capture_now    (capture_now),
      .cap_valid      (cap_valid),
      .capture        (capture),
      .pulse_idle     (pulse_idle),
      .pulse_idle_next(pulse_idle_next),
      .suspended      (suspended),
      .hv_up          (hv_up),
      .hv_fail        (hv_fail),
      .pulse_done     (pulse_done),
      .pulse_status   (pulse_status),
      .pulse_began    (pulse_began)
  );

  // ---------------------------------------------------------------------------
  // SECDED decoder, shared by host reads and voted client reads
  // ---------------------------------------------------------------------------
  cbr_secded_dec #(
      .TAG_W(TAG_W)
  ) u_secded_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (dec_in_valid),
      .in_code     (dec_in_code),
      .in_tag      (dec_in_tag),
      .s1_syndrome (dec_s1_syndrome),
      .s1_single   (dec_s1_single),
      .s1_double   (dec_s1_double),
      .out_valid   (dec_out_valid),
      .out_data    (dec_out_data),
      .out_code    (dec_out_code),
      .out_flip    (dec_out_flip),
      .out_single  (dec_out_single),
      .out_double  (dec_out_double),
      .out_syndrome(dec_out_syndrome),
      .out_tag     (dec_out_tag)
  );

  // ---------------------------------------------------------------------------
  // BCH pair decoder and pair response register
  // ---------------------------------------------------------------------------
  cbr_bch_dec #(
      .TAG_W(PAIR_TAG_W)
  ) u_bch_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (pair_in_valid),
      .in_second        (pair_in_second),
      .in_code          (dec_in_code),
      .in_tag           (pair_in_tag),
      .out_valid        (pair_out_valid),
      .out_code         (pair_out_code),
      .out_flip         (pair_out_flip),
      .out_corrected    (pair_out_bits),
      .out_uncorrectable(pair_out_uncorrectable),
      .out_read         (pair_out_read),
      .out_roots        (pair_out_roots),
      .out_fix          (pair_out_fix),
      .out_s1           (pair_out_s1),
      .out_s3           (pair_out_s3),
      .out_tag          (pair_out_tag)
  );

  // The second decoder stage fills most of a cycle, so its outcome is
  // registered here before it reaches the host port or a client. The roots
  // and the fix flag are taken apart and gated after the register, because
  // the fan-out of the fix flag to every cell did not fit in the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_rsp_valid_q <= 1'b0;
      pair_rsp_tag_q   <= '0;
    end else begin
      pair_rsp_valid_q <= pair_out_valid;
      if (pair_out_valid) pair_rsp_tag_q <= pair_out_tag;
    end
  end

  // data fields, qualified by the valid flag
  always_ff @(posedge clk) begin
    if (pair_out_valid) begin
      pair_rsp_read_q          <= pair_out_read;
      pair_rsp_roots_q         <= pair_out_roots;
      pair_rsp_fix_q           <= pair_out_fix;
      pair_rsp_bits_q          <= pair_out_bits;
      pair_rsp_uncorrectable_q <= pair_out_uncorrectable;
      pair_rsp_s1_q            <= pair_out_s1;
      pair_rsp_s3_q            <= pair_out_s3;
    end
  end

  // the combined outputs serve the decoder's checker and bench
  logic unused_pair_outputs;
  assign unused_pair_outputs = ^{pair_out_code, pair_out_flip};

endmodule
