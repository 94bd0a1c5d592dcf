// =============================================================================
// cbr_bank_seq_fv.sv : bank arbiter, reference and sequencer proof wrapper
// =============================================================================

module cbr_bank_seq_fv
  import cbr_pkg::*;
#(
    // 1 adds the bounded acceptance check and a small configuration
    parameter bit LIVE = 1'b0,
    // 1 checks the host priority rule alone
    parameter bit PREEMPT = 1'b0,
    // 1 checks the end of a held host read on an idle bank
    parameter bit HOST_END = 1'b0,
    // 1 lets the nominal code change once in the host end check
    parameter bit HOST_CHANGE = 1'b0,
    // 1 runs the bank in BCH mode and checks the pair rules
    parameter bit BCH = 1'b0,
    // 1 checks the response cycles of a host pair on an idle bank (BCH only)
    parameter bit PAIR_END = 1'b0,
    // 1 holds the nominal code, keeps the change-pending flag low and sets
    // RD_WAIT to 2 or more (BCH only)
    parameter bit STEADY = 1'b0,
    parameter int unsigned ACCEPT_BOUND = 64,
    // wait cycles beyond the specified bound that fail it
    parameter int unsigned HOST_END_MARGIN = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_start,
    input ref_t nominal_ref,
    input logic code_pending,
    input ref_t pv_offset,
    input ref_t ev_offset,
    input logic ready,

    // host port
    input logic   fast_strobe,
    input maddr_t fast_addr,
    input logic   host_req_valid,
    input maddr_t host_req_addr,

    // lower clients: PE, record store, repair, BIST, test
    input logic      [4:0] lo_valid,
    input bank_op_e  [4:0] lo_op,
    input maddr_t    [4:0] lo_addr,
    input ref_t      [4:0] lo_ref,
    input vote_e     [4:0] lo_votes,
    input logic      [4:0] lo_ask_pair,
    input codeword_t       pe_mask,
    input logic            hv_hold,

    // macro
    input codeword_t rdata,
    input logic      settle_done,
    input logic      hv_ready,

    // decoder
    input logic      [SYND_W-1:0] dec_s1_syndrome,
    input logic                   dec_s1_single,
    input logic                   dec_s1_double,
    input logic                   dec_out_valid,
    input line_t                  dec_out_data,
    input codeword_t              dec_out_code,
    input codeword_t              dec_out_flip,
    input logic                   dec_out_single,
    input logic                   dec_out_double,
    input logic      [SYND_W-1:0] dec_out_syndrome,
    input logic      [       7:0] dec_out_tag
);

  localparam int unsigned TAG_W = 8;
  localparam int unsigned PAIR_TAG_W = 5;
  localparam int unsigned LOWER = 5;
  localparam int unsigned LIVE_CLIENT = 1;  // record store

  // ---------------------------------------------------------------------------
  // Reset in the first cycle and a fixed configuration
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  cfg_t cfg_q;
  cfg_t cfg;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) cfg_q <= cfg_start;
  end

  // The bank's codes follow the temperature trim as well as the register
  // writes, so NOMINAL_REF and both offsets may change in any cycle. The
  // nominal code changes only in a change-pending cycle, as the register of an
  // untrimmed bank loads on the write edge, or in the cycle after it, as the
  // trim unit loads the effective code. The rest stays fixed.
  always_comb begin
    cfg             = cfg_q;
    cfg.nominal_ref = nominal_ref;
    cfg.pv_offset   = pv_offset;
    cfg.ev_offset   = ev_offset;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  logic code_pending_q;
  ref_t nominal_q;

  always_ff @(posedge clk) begin
    code_pending_q <= code_pending;
    nominal_q      <= nominal_ref;
  end

  always_comb begin
    if (!init_q && !code_pending && !code_pending_q) assume (nominal_ref == nominal_q);
  end

  // ---------------------------------------------------------------------------
  // Units under proof, wired as in the bank
  // ---------------------------------------------------------------------------
  cbr_host_if host ();
  cbr_bank_if pe_rd ();
  cbr_bank_if rec_rd ();
  cbr_bank_if repair_rd ();
  cbr_bank_if bist_rd ();
  cbr_bank_if test_rd ();
  cbr_macro_if macro ();

  logic [LOWER-1:0] lo_ready;

  assign host.fast_strobe    = fast_strobe;
  assign host.fast_addr      = fast_addr;
  assign host.req_valid      = host_req_valid;
  assign host.req_addr       = host_req_addr;

  assign pe_rd.req_valid     = lo_valid[0];
  assign pe_rd.req_op        = lo_op[0];
  assign pe_rd.req_addr      = lo_addr[0];
  assign pe_rd.req_ref       = lo_ref[0];
  assign pe_rd.req_votes     = lo_votes[0];
  assign pe_rd.req_mask      = pe_mask;
  assign pe_rd.req_pair      = BCH & lo_ask_pair[0];
  assign lo_ready[0]         = pe_rd.req_ready;

  assign rec_rd.req_valid    = lo_valid[1];
  assign rec_rd.req_op       = lo_op[1];
  assign rec_rd.req_addr     = lo_addr[1];
  assign rec_rd.req_ref      = lo_ref[1];
  assign rec_rd.req_votes    = lo_votes[1];
  assign rec_rd.req_mask     = '0;
  assign rec_rd.req_pair     = BCH & lo_ask_pair[1];
  assign lo_ready[1]         = rec_rd.req_ready;

  assign repair_rd.req_valid = lo_valid[2];
  assign repair_rd.req_op    = lo_op[2];
  assign repair_rd.req_addr  = lo_addr[2];
  assign repair_rd.req_ref   = lo_ref[2];
  assign repair_rd.req_votes = lo_votes[2];
  assign repair_rd.req_mask  = '0;
  assign repair_rd.req_pair  = BCH & lo_ask_pair[2];
  assign lo_ready[2]         = repair_rd.req_ready;

  assign bist_rd.req_valid   = lo_valid[3];
  assign bist_rd.req_op      = lo_op[3];
  assign bist_rd.req_addr    = lo_addr[3];
  assign bist_rd.req_ref     = lo_ref[3];
  assign bist_rd.req_votes   = lo_votes[3];
  assign bist_rd.req_mask    = '0;
  assign bist_rd.req_pair    = BCH & lo_ask_pair[3];
  assign lo_ready[3]         = bist_rd.req_ready;

  assign test_rd.req_valid   = lo_valid[4];
  assign test_rd.req_op      = lo_op[4];
  assign test_rd.req_addr    = lo_addr[4];
  assign test_rd.req_ref     = lo_ref[4];
  assign test_rd.req_votes   = lo_votes[4];
  assign test_rd.req_mask    = '0;
  assign test_rd.req_pair    = BCH & lo_ask_pair[4];
  assign lo_ready[4]         = test_rd.req_ready;

  assign macro.rdata         = rdata;
  assign macro.settle_done   = settle_done;
  assign macro.hv_ready      = hv_ready;

  ref_t                       ref_code;
  logic                       settled;
  logic                       settled_next;
  logic                       settling;
  logic                       settle_timeout;
  logic                       settle_done_seq;
  logic                       code_change;
  ref_t                       code_next;
  logic                       rd_busy;
  logic                       rd_busy_next;
  logic                       cap_valid;
  codeword_t                  capture;
  logic                       pulse_idle;
  logic                       pulse_idle_next;
  logic                       suspended;
  logic                       hv_up;
  logic                       hv_fail;
  logic                       pulse_done;
  bank_rsp_e                  pulse_status;
  logic                       pulse_began;
  logic                       rd_issue;
  maddr_t                     rd_addr;
  logic                       pulse_start;
  logic                       pulse_erase;
  maddr_t                     pulse_addr;
  codeword_t                  pulse_mask;
  logic                       host_pending;
  logic                       pair_busy;
  maddr_t                     seq_fast_addr;
  logic                       capture_now;
  logic                       pair_in_valid;
  logic                       pair_in_second;
  logic      [PAIR_TAG_W-1:0] pair_in_tag;
  logic                       hv_want;
  logic                       hv_want_erase;
  logic                       dec_in_valid;
  codeword_t                  dec_in_code;
  logic      [     TAG_W-1:0] dec_in_tag;

  ecc_mode_e                  mode;

  assign mode = BCH ? MODE_BCH : MODE_SECDED;

  // pair decoder and its response register, as in the bank
  logic                                      pair_out_valid;
  logic                    [ PAIR_TAG_W-1:0] pair_out_tag;
  logic                    [CORR_BITS_W-1:0] pair_out_bits;
  logic                                      pair_out_uncorrectable;
  cbr_bch_pkg::gf_t                          pair_out_s1;
  cbr_bch_pkg::gf_t                          pair_out_s3;
  logic                                      pair_rsp_valid_q;
  logic                    [ PAIR_TAG_W-1:0] pair_rsp_tag_q;
  cbr_bch_pkg::pair_code_t                   pair_rsp_read_q;
  cbr_bch_pkg::pair_code_t                   pair_rsp_roots_q;
  logic                                      pair_rsp_fix_q;
  logic                    [CORR_BITS_W-1:0] pair_rsp_bits_q;
  logic                                      pair_rsp_uncorrectable_q;
  cbr_bch_pkg::gf_t                          pair_rsp_s1_q;
  cbr_bch_pkg::gf_t                          pair_rsp_s3_q;

  if (BCH) begin : g_pair_dec
    cbr_bch_pkg::pair_code_t pair_out_read;
    cbr_bch_pkg::pair_code_t pair_out_roots;
    cbr_bch_pkg::pair_code_t pair_out_code;
    cbr_bch_pkg::pair_code_t pair_out_flip;
    logic                    pair_out_fix;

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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pair_rsp_valid_q <= 1'b0;
        pair_rsp_tag_q   <= '0;
      end else begin
        pair_rsp_valid_q <= pair_out_valid;
        if (pair_out_valid) pair_rsp_tag_q <= pair_out_tag;
      end
    end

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

    logic unused_pair_outputs;
    assign unused_pair_outputs = ^{pair_out_code, pair_out_flip};
  end else begin : g_no_pair_dec
    assign pair_out_valid           = 1'b0;
    assign pair_out_tag             = '0;
    assign pair_out_bits            = '0;
    assign pair_out_uncorrectable   = 1'b0;
    assign pair_out_s1              = '0;
    assign pair_out_s3              = '0;
    assign pair_rsp_valid_q         = 1'b0;
    assign pair_rsp_tag_q           = '0;
    assign pair_rsp_read_q          = '0;
    assign pair_rsp_roots_q         = '0;
    assign pair_rsp_fix_q           = 1'b0;
    assign pair_rsp_bits_q          = '0;
    assign pair_rsp_uncorrectable_q = 1'b0;
    assign pair_rsp_s1_q            = '0;
    assign pair_rsp_s3_q            = '0;
  end

  cbr_bank_arb #(
      .TAG_W(TAG_W)
  ) u_arb (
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
      .invalidate            (pulse_began),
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
      .fast_addr             (seq_fast_addr),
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
      .settle_done (settle_done_seq),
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
      .settle_done    (settle_done_seq),
      .fast_strobe    (fast_strobe),
      .fast_addr      (seq_fast_addr),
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
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                                                                    rst_q;
  logic                                                                    host_valid_q;
  logic                                                                    host_ready_q;
  logic                                                                    host_error_q;
  logic [LOWER-1:0]                                                        lo_valid_q;
  logic [LOWER-1:0]                                                        lo_ready_q;
  logic [LOWER-1:0][$bits(bank_op_e)+$bits(maddr_t)+REF_W+$bits(vote_e):0] lo_fields_q;
  ref_t                                                                    ref_code_q;
  logic                                                                    hv_ready_q;

  always_ff @(posedge clk) begin
    rst_q        <= rst_n;
    host_valid_q <= host_req_valid;
    host_ready_q <= host.req_ready;
    host_error_q <= host.req_error;
    lo_valid_q   <= lo_valid;
    lo_ready_q   <= lo_ready;
    ref_code_q   <= macro.ref_code;
    hv_ready_q   <= hv_ready;
    for (int c = 0; c < LOWER; c++) begin
      lo_fields_q[c] <= {lo_op[c], lo_addr[c], lo_ref[c], lo_votes[c], lo_ask_pair[c]};
    end
  end

  // ---------------------------------------------------------------------------
  // Client rules
  // ---------------------------------------------------------------------------
  // The host port strobes only under fast_ok and never while it holds a read.
  // Every request is held with its fields until accepted. The engine holds HV
  // from its pulse request until the pulse has ended.
  always_comb begin
    if (rst_n) begin
      assume (!fast_strobe || host.fast_ok);
      assume (!(fast_strobe && host_req_valid));
      assume (pulse_idle || hv_hold);
      assume (!(lo_valid[0] && lo_op[0] != OP_READ) || hv_hold);
    end
    if (rst_n && rst_q) begin
      assume (!(host_valid_q && !host_ready_q && !host_error_q) || host_req_valid);
      for (int c = 0; c < LOWER; c++) begin
        if (lo_valid_q[c] && !lo_ready_q[c]) begin
          assume (lo_valid[c]);
          assume ({lo_op[c], lo_addr[c], lo_ref[c], lo_votes[c], lo_ask_pair[c]} == lo_fields_q[c]);
        end
      end
    end
    for (int c = 1; c < LOWER; c++) begin
      assume (lo_op[c] == OP_READ);
    end
  end

  // ---------------------------------------------------------------------------
  // Settle window seen at the pins
  // ---------------------------------------------------------------------------
  // An independent copy of the settle rule: a new code must see settle_done
  // low after the blanking, then high, with SETTLE_MIN cycles passed. A code
  // driven again unchanged keeps the low it has seen.
  logic [TIMEOUT_W-1:0] since_q;
  logic [TIMEOUT_W-1:0] since_now;
  logic                 low_seen_q;
  logic                 pin_settled_q;
  logic                 settle_event;

  assign since_now = (since_q == '1) ? since_q : since_q + 1'b1;
  assign settle_event = low_seen_q
                      & settle_done
                      & (since_now > TIMEOUT_W'(SETTLE_BLANK))
                      & (since_now >= TIMEOUT_W'(cfg.settle_min));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q       <= '1;
      low_seen_q    <= 1'b0;
      pin_settled_q <= 1'b0;
    end else if (code_change) begin
      since_q       <= '0;
      low_seen_q    <= low_seen_q && (code_next == macro.ref_code);
      pin_settled_q <= 1'b0;
    end else begin
      since_q <= since_now;
      if (since_now > TIMEOUT_W'(SETTLE_BLANK) && !settle_done) low_seen_q <= 1'b1;
      if (settle_event) pin_settled_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read window seen at the pins, strobe cycle 1 to capture cycle RD_WAIT
  // ---------------------------------------------------------------------------
  logic                 window_q;
  logic [RD_WAIT_W-1:0] window_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q       <= 1'b0;
      window_count_q <= '0;
    end else if (macro.rd_strobe) begin
      window_q       <= (cfg.rd_wait > RD_WAIT_W'(1));
      window_count_q <= RD_WAIT_W'(2);
    end else if (window_q && window_count_q >= cfg.rd_wait) begin
      window_q <= 1'b0;
    end else if (window_q) begin
      window_count_q <= window_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Host reads served while each lower client waits
  // ---------------------------------------------------------------------------
  logic                            host_issue;
  logic [LOWER-1:0][PREEMPT_W-1:0] served_q;

  assign host_issue = fast_strobe | host.req_ready;

  // host reads and the second read of a host pair, in their issue cycle
  logic host_read_issue;

  assign host_read_issue = host_issue | u_arb.host_next_issue;

  logic host_strobe_q;

  always_ff @(posedge clk) host_strobe_q <= rst_n && host_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      for (int c = 0; c < LOWER; c++) begin
        if (lo_ready[c]) served_q[c] <= '0;
        else if (host_issue && lo_valid[c] && served_q[c] != '1) served_q[c] <= served_q[c] + 1'b1;
      end
    end
  end

  // A lower read request ended while the current held host read waits. Only
  // the engine asks for pulses.
  logic [LOWER-1:0] lo_is_read;
  logic             host_waits;
  logic             lower_done_q;

  always_comb begin
    for (int c = 0; c < LOWER; c++) lo_is_read[c] = (c != 0) || (lo_op[c] == OP_READ);
  end

  assign host_waits = host_pending & ~host.req_ready & ~host.req_error;

  always_ff @(posedge clk) begin
    if (!rst_n) lower_done_q <= 1'b0;
    else lower_done_q <= host_waits & (lower_done_q | (|(lo_ready & lo_is_read)));
  end

  // ---------------------------------------------------------------------------
  // Pairs in BCH mode
  // ---------------------------------------------------------------------------
  // Each client reads only sectors whose three low bits give its client
  // number (the host 0), so the sector of every strobe names its request. The
  // arbiter looks at an address only to tell main and spare sectors from
  // information sectors, so no grant order is lost by this.
  logic host_pair_wait;

  if (BCH) begin : g_pair
    localparam int unsigned SECT_ID_W = 3;
    localparam int unsigned COUNT_W = 4;

    function automatic logic pair_sector(input maddr_t addr);
      return addr.psect < PSECT_W'(PSECT_INFO_BASE);
    endfunction

    function automatic logic [COUNT_W-1:0] votes_of(input vote_e votes);
      unique case (votes)
        VOTE_3:  return COUNT_W'(3);
        VOTE_5:  return COUNT_W'(5);
        default: return COUNT_W'(1);
      endcase
    endfunction

    always_comb begin
      if (STEADY) begin
        assume (cfg.rd_wait >= RD_WAIT_W'(2));
        assume (!code_pending);
        assume (nominal_ref == cfg_q.nominal_ref);
      end
      assume (host_req_addr.psect[SECT_ID_W-1:0] == SECT_ID_W'(CL_HOST));
      assume (fast_addr.psect[SECT_ID_W-1:0] == SECT_ID_W'(CL_HOST));
      for (int c = 0; c < LOWER; c++) begin
        assume (lo_addr[c].psect[SECT_ID_W-1:0] == SECT_ID_W'(c + 1));
      end
    end

    // host issue of the previous cycle, whose strobe is in this cycle
    logic   host_issue_pair_q;
    maddr_t host_issue_addr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        host_issue_pair_q <= 1'b0;
        host_issue_addr_q <= '0;
      end else begin
        host_issue_pair_q <= 1'b0;
        if (fast_strobe) begin
          host_issue_pair_q <= pair_sector(fast_addr);
          host_issue_addr_q <= fast_addr;
        end else if (host.req_ready) begin
          host_issue_pair_q <= pair_sector(host_req_addr);
          host_issue_addr_q <= host_req_addr;
        end
      end
    end

    // First strobe of a pair. A lower client's pair is still held at its
    // first strobe, because it is accepted with its last read. A strobe in
    // flight belongs to the pair in flight.
    logic                   flight_q;
    logic   [SECT_ID_W-1:0] strobe_id;
    logic   [    LOWER-1:0] lo_pair_start;
    logic                   host_pair_start;
    logic                   pair_start;
    maddr_t                 start_addr;
    logic   [  COUNT_W-1:0] start_votes;

    assign strobe_id = macro.addr.psect[SECT_ID_W-1:0];
    assign host_pair_start = macro.rd_strobe & ~flight_q & host_strobe_q & host_issue_pair_q;

    always_comb begin
      for (int c = 0; c < LOWER; c++) begin
        lo_pair_start[c] = macro.rd_strobe & ~flight_q & ~host_strobe_q
                         & (strobe_id == SECT_ID_W'(c + 1))
                         & lo_valid[c] & lo_ask_pair[c] & (lo_op[c] == OP_READ)
                         & pair_sector(lo_addr[c]) & ~(rst_q && lo_ready_q[c]);
      end
    end

    always_comb begin
      start_addr  = host_issue_addr_q;
      start_votes = COUNT_W'(1);
      for (int c = 0; c < LOWER; c++) begin
        if (lo_pair_start[c]) begin
          start_addr  = lo_addr[c];
          start_votes = votes_of(lo_votes[c]);
        end
      end
    end

    // Pair in flight from the cycle after its first strobe to the capture of
    // its last read
    logic                   flight_host_q;
    maddr_t                 flight_addr_q;
    logic   [  COUNT_W-1:0] flight_votes_q;
    logic   [  COUNT_W-1:0] strobes_q;
    logic   [  COUNT_W-1:0] strobes_now;
    logic   [RD_WAIT_W-1:0] gap_q;
    logic   [RD_WAIT_W-1:0] spacing;
    logic                   chain_cond_q;
    logic                   pin_capture;
    logic                   pair_strobe;
    logic                   pair_last_capture;
    logic                   pair_abort;
    logic                   flight_d_q;
    logic                   in_flight;

    assign pair_start = host_pair_start | (|lo_pair_start);
    assign in_flight = pair_start | flight_q;
    assign pair_strobe = macro.rd_strobe & in_flight;
    assign strobes_now = pair_start ? COUNT_W'(1) : strobes_q + COUNT_W'(pair_strobe);
    assign pin_capture = (macro.rd_strobe && cfg.rd_wait <= RD_WAIT_W'(1))
                       || (window_q && window_count_q >= cfg.rd_wait);
    assign spacing = (cfg.rd_wait < RD_WAIT_W'(2)) ? RD_WAIT_W'(2) : cfg.rd_wait;
    assign pair_last_capture = in_flight && pin_capture
                            && strobes_now == (pair_start ? start_votes : flight_votes_q) << 1;
    assign pair_abort = flight_q && flight_host_q && host.req_error;
    assign host_pair_wait = flight_q && flight_host_q && strobes_q == COUNT_W'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_q       <= 1'b0;
        flight_host_q  <= 1'b0;
        flight_addr_q  <= '0;
        flight_votes_q <= '0;
        strobes_q      <= '0;
        gap_q          <= '0;
        chain_cond_q   <= 1'b0;
        flight_d_q     <= 1'b0;
      end else begin
        flight_d_q   <= in_flight;
        chain_cond_q <= !code_pending && macro.ref_code == cfg.nominal_ref;
        if (pair_start) begin
          flight_host_q  <= host_pair_start;
          flight_addr_q  <= start_addr;
          flight_votes_q <= start_votes;
        end
        flight_q  <= in_flight && !pair_last_capture && !pair_abort;
        strobes_q <= strobes_now;
        if (pair_strobe) gap_q <= RD_WAIT_W'(1);
        else if (gap_q != '1) gap_q <= gap_q + 1'b1;
      end
    end

    // line of the next strobe of the pair in flight
    maddr_t expect_addr;

    always_comb begin
      expect_addr = pair_start ? start_addr : flight_addr_q;
      expect_addr.line[0] = !pair_start && strobes_q >= flight_votes_q;
    end

    always_comb begin
      if (rst_n) begin
        a_pair_first_line : assert (!pair_start || macro.addr == expect_addr);

        a_pair_unit :
        assert (!(flight_q && macro.rd_strobe) ||
                (strobes_q < flight_votes_q << 1 && macro.addr == expect_addr));

        a_pair_no_pulse : assert (!in_flight || (!macro.prog_en && !macro.erase_en));

        a_pair_no_pulse_start : assert (!flight_d_q || !pulse_began);

        // the pair's own code stays applied, and a host pair moves on when the
        // nominal code in force is applied with no change pending
        a_pair_chain :
        assert (!(flight_q && gap_q == spacing && strobes_q < flight_votes_q << 1 &&
                  (!flight_host_q || chain_cond_q)) || macro.rd_strobe);

        a_pair_error_on_wait :
        assert (!(flight_q && flight_host_q && host.req_error) || host_pair_wait);
      end
    end

    // -------------------------------------------------------------------------
    // Response cycles of a host pair on an idle bank
    // -------------------------------------------------------------------------
    // The flags come two cycles and the data three cycles after the capture
    // of line 2k + 1, and nothing else reaches the host in between.
    if (PAIR_END) begin : g_pair_end
      logic [2:0] after_q;
      logic       window_host_q;
      logic       host_pair_end;

      assign host_pair_end = pair_last_capture && (pair_start ? host_pair_start : flight_host_q);

      always_comb begin
        assume (cfg.rd_wait <= RD_WAIT_W'(8));
        assume (cfg.settle_min <= SETTLE_W'(4));
        assume (lo_valid == '0);
        assume (ready);
        assume (!code_pending);
        assume (nominal_ref == cfg_q.nominal_ref);
        if (rst_n && (flight_q || after_q[1:0] != '0)) assume (!fast_strobe && !host_req_valid);
      end

      // the SECDED decoder answers in the next cycle with the tag it took
      logic             dec_valid_q;
      logic [TAG_W-1:0] dec_tag_q;

      always_ff @(posedge clk) begin
        dec_valid_q <= rst_n && dec_in_valid;
        dec_tag_q   <= dec_in_tag;
      end

      always_comb begin
        if (rst_q) begin
          assume (dec_out_valid == dec_valid_q);
          if (dec_valid_q) assume (dec_out_tag == dec_tag_q);
        end else begin
          assume (!dec_out_valid);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          after_q       <= '0;
          window_host_q <= 1'b0;
        end else begin
          after_q       <= {after_q[1:0], host_pair_end};
          window_host_q <= (host_pair_start || window_host_q) && !after_q[2];
        end
      end

      always_comb begin
        if (rst_n && window_host_q) begin
          a_pair_flag_cycle : assert (host.flag_valid == after_q[1]);
          a_pair_data_cycle : assert (host.data_valid == after_q[2]);
          a_pair_no_error : assert (!host.req_error);
        end
      end
    end
  end else begin : g_no_pair
    assign host_pair_wait = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Safety assertions
  // ---------------------------------------------------------------------------
  logic lo_read_issue;
  int   lo_client;

  assign lo_read_issue = rd_issue & ~host.req_ready;
  assign lo_client     = int'(u_arb.pick) - 1;

  always_comb begin
    if (rst_n && !PREEMPT) begin
      a_strobe_settled : assert (!macro.rd_strobe || pin_settled_q);

      a_code_held_in_read :
      assert (!(macro.rd_strobe || window_q) || (!code_change && macro.ref_code == ref_code_q));

      a_strobe_spacing : assert (!(macro.rd_strobe && window_q));

      a_host_at_nominal :
      assert (!host_read_issue || (macro.ref_code == cfg.nominal_ref && pin_settled_q && !code_change));

      // checked at the issue, because a read issued in the cycle that ends
      // on the write edge is strobed after it at the old code
      a_host_not_while_pending : assert (!host_read_issue || !code_pending);

      a_no_strobe_in_pulse :
      assert (!(macro.rd_strobe || window_q) || (!macro.prog_en && !macro.erase_en));

      a_one_enable : assert (!(macro.prog_en && macro.erase_en));

      a_one_macro_action : assert (int'(fast_strobe) + int'(rd_issue) + int'(pulse_start) <= 1);

      a_fast_path_alone : assert (!fast_strobe || (!code_change && !rd_issue && !pulse_start));

      a_one_lower_client : assert ((lo_ready & (lo_ready - 1'b1)) == '0);

      a_host_excludes_lower_grant : assert (!host_issue || !(lo_read_issue || pulse_start));

      a_no_pulse_over_host : assert (!pulse_start || !host_pending);

      a_host_error_alone :
      assert (!host.req_error || (!host.req_ready && !rd_issue && !fast_strobe));

      a_host_error_at_nominal :
      assert (!host.req_error ||
              ((host_req_valid || host_pair_wait) && macro.ref_code == cfg.nominal_ref && !settled));
    end

    if (rst_n && PREEMPT) begin
      a_lower_read_over_host :
      assert (!(lo_read_issue && host_pending) || served_q[lo_client] >= cfg.preempt_limit);

      a_host_after_one_lower :
      assert (!(cfg.preempt_limit == '0 && lower_done_q && host_waits && lo_read_issue));
    end

    if (rst_n && rst_q && !PREEMPT) begin
      a_enable_with_hv :
      assert (!(macro.prog_en || macro.erase_en) || (macro.hv_req && hv_ready && hv_ready_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Bounded acceptance
  // ---------------------------------------------------------------------------
  // With a small configuration, a record-store read held while the host and
  // the engine stay idle is accepted within ACCEPT_BOUND cycles.
  if (LIVE) begin : g_live
    logic [7:0] wait_q;

    always_comb begin
      assume (cfg.rd_wait <= RD_WAIT_W'(2));
      assume (cfg.settle_min <= SETTLE_W'(4));
      assume (cfg.settle_timeout >= TIMEOUT_W'(1) && cfg.settle_timeout <= TIMEOUT_W'(8));
      assume (cfg.hv_timeout <= TIMEOUT_W'(3));
      assume (cfg.suspend_cycles <= SUSPEND_W'(2));
      assume (cfg.resume_min <= PULSE_W'(2));
      assume (cfg.prog_pulse <= PULSE_W'(3));
      assume (cfg.erase_pulse <= PULSE_W'(3));
      assume (nominal_ref == cfg_q.nominal_ref);
      assume (lo_op[LIVE_CLIENT] == OP_READ);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !lo_valid[LIVE_CLIENT] || lo_ready[LIVE_CLIENT] || host_req_valid ||
          fast_strobe || lo_valid[0] || !ready) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        a_accept_bound : assert (wait_q < 8'(ACCEPT_BOUND));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bounded end of a held host read
  // ---------------------------------------------------------------------------
  // With the lower clients and the engine idle and a small configuration, a
  // held host read is issued or ended by a settle error after at most
  // SETTLE_TIMEOUT + RD_WAIT cycles of waiting, or 2 x (SETTLE_TIMEOUT +
  // RD_WAIT) + 1 with one change of the nominal code, the one cycle being the
  // change-pending flag. A margin of 0 fails.
  if (HOST_END) begin : g_host_end
    logic [7:0] host_wait_q;

    always_comb begin
      assume (cfg.rd_wait >= RD_WAIT_W'(1) && cfg.rd_wait <= RD_WAIT_W'(3));
      assume (cfg.settle_min <= SETTLE_W'(8));
      assume (cfg.settle_timeout >= TIMEOUT_W'(1) && cfg.settle_timeout <= TIMEOUT_W'(12));
      assume (lo_valid == '0);
      assume (ready);
    end

    // A band change of the trim unit moves the nominal code at most once in
    // the wait of a read, because TRIM_DWELL is longer than that wait.
    logic nominal_moved_q;
    ref_t nominal_last_q;

    always_ff @(posedge clk) begin
      if (init_q) nominal_moved_q <= 1'b0;
      else if (nominal_ref != cfg_q.nominal_ref) nominal_moved_q <= 1'b1;
    end

    // The change-pending flag comes once, with that change.
    logic pending_seen_q;

    always_ff @(posedge clk) begin
      if (init_q) pending_seen_q <= 1'b0;
      else if (code_pending) pending_seen_q <= 1'b1;
    end

    always_comb begin
      if (!HOST_CHANGE)
        assume (nominal_ref == cfg_q.nominal_ref);
        else if (nominal_moved_q) assume (nominal_ref == nominal_last_q);
      if (!HOST_CHANGE)
        assume (!code_pending);
        else if (pending_seen_q) assume (!code_pending);
    end

    always_ff @(posedge clk) nominal_last_q <= nominal_ref;

    logic [31:0] host_end_limit;

    assign host_end_limit = HOST_CHANGE ?
        32'd2 * (32'(cfg.settle_timeout) + 32'(cfg.rd_wait)) + 32'd1 :
        32'(cfg.settle_timeout) + 32'(cfg.rd_wait);

    always_ff @(posedge clk) begin
      if (!rst_n || !host_req_valid || host.req_ready || host.req_error) begin
        host_wait_q <= '0;
      end else if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        a_host_end_bound : assert (32'(host_wait_q) < host_end_limit + HOST_END_MARGIN);
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{
      settled_next,
      settling,
      dec_in_valid,
      dec_in_code,
      dec_in_tag,
      pair_in_valid,
      pair_in_second,
      pair_in_tag,
      host.flag_bits,
      host.flag_s3,
      host.data,
      host.data_valid,
      macro.addr,
      macro.prog_mask,
      macro.hv_mode
  };

endmodule
