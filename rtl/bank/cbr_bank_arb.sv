// =============================================================================
// cbr_bank_arb.sv : bank client arbiter, vote stage and response routing
// =============================================================================

module cbr_bank_arb
  import cbr_pkg::*;
#(
    parameter int unsigned TAG_W      = 8,
    parameter int unsigned PAIR_TAG_W = 5
) (
    input logic      clk,
    input logic      rst_n,
    input cfg_t      cfg,
    input logic      ready,
    input logic      code_pending,
    input ecc_mode_e mode,

    // clients
    cbr_host_if.bank host,
    cbr_bank_if.arb  pe_rd,
    cbr_bank_if.arb  rec_rd,
    cbr_bank_if.arb  repair_rd,
    cbr_bank_if.arb  bist_rd,
    cbr_bank_if.arb  test_rd,

    input logic invalidate,

    // sense reference
    input  ref_t ref_code,
    input  logic settled,
    input  logic settled_next,
    input  logic settling,
    input  logic settle_timeout,
    output logic code_change,
    output ref_t code_next,

    // macro sequencer
    input  logic      rd_busy,
    input  logic      rd_busy_next,
    input  logic      capture_now,
    input  logic      cap_valid,
    input  codeword_t capture,
    input  logic      pulse_idle,
    input  logic      pulse_idle_next,
    input  logic      suspended,
    input  logic      hv_up,
    input  logic      hv_fail,
    input  logic      pulse_done,
    input  bank_rsp_e pulse_status,
    output logic      rd_issue,
    output maddr_t    rd_addr,
    output logic      pulse_start,
    output logic      pulse_erase,
    output maddr_t    pulse_addr,
    output codeword_t pulse_mask,
    output logic      host_pending,
    output logic      pair_busy,
    output maddr_t    fast_addr,
    output logic      hv_want,
    output logic      hv_want_erase,

    // decoder
    output logic                   dec_in_valid,
    output codeword_t              dec_in_code,
    output logic      [ TAG_W-1:0] dec_in_tag,
    input  logic      [SYND_W-1:0] dec_s1_syndrome,
    input  logic                   dec_s1_single,
    input  logic                   dec_s1_double,
    input  logic                   dec_out_valid,
    input  line_t                  dec_out_data,
    input  codeword_t              dec_out_code,
    input  codeword_t              dec_out_flip,
    input  logic                   dec_out_single,
    input  logic                   dec_out_double,
    input  logic      [SYND_W-1:0] dec_out_syndrome,
    input  logic      [ TAG_W-1:0] dec_out_tag,

    // pair decoder outcome, for the host flags
    output logic                               pair_in_valid,
    output logic                               pair_in_second,
    output logic             [ PAIR_TAG_W-1:0] pair_in_tag,
    input  logic                               pair_out_valid,
    input  logic             [ PAIR_TAG_W-1:0] pair_out_tag,
    input  logic             [CORR_BITS_W-1:0] pair_out_bits,
    input  logic                               pair_out_uncorrectable,
    input  cbr_bch_pkg::gf_t                   pair_out_s1,
    input  cbr_bch_pkg::gf_t                   pair_out_s3,

    // pair response register
    input logic                                      pair_rsp_valid,
    input logic                    [ PAIR_TAG_W-1:0] pair_rsp_tag,
    input cbr_bch_pkg::pair_code_t                   pair_rsp_read,
    input cbr_bch_pkg::pair_code_t                   pair_rsp_roots,
    input logic                                      pair_rsp_fix,
    input logic                    [CORR_BITS_W-1:0] pair_rsp_bits,
    input logic                                      pair_rsp_uncorrectable,
    input cbr_bch_pkg::gf_t                          pair_rsp_s1,
    input cbr_bch_pkg::gf_t                          pair_rsp_s3
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  localparam int unsigned VOTE_CNT_W = 3;
  localparam int unsigned GROUP_CNT_W = 4;

  // client arrays cover every code of client_e, the spare codes tied off
  localparam int unsigned SLOTS = 1 << CLIENT_W;

  typedef logic [VOTE_CNT_W-1:0] vote_cnt_t;
  typedef logic [GROUP_CNT_W-1:0] group_cnt_t;

  // decoder tag, carried from the capture to the response
  typedef struct packed {
    logic      host;
    logic      read;
    logic      raw;
    client_e   client;
    bank_rsp_e status;
  } tag_t;

  // pair decoder tag, with the line of the pair that the host asked for
  typedef struct packed {
    logic    host;
    client_e client;
    logic    second;
  } pair_tag_t;

  // read in flight, kept until the next issue, and the read captured
  typedef struct packed {
    logic      host;
    client_e   client;
    logic      first;
    logic      last;
    vote_cnt_t threshold;
    logic      pair;
    logic      second;
    logic      raw;
  } rd_tag_t;

  function automatic vote_cnt_t vote_total(input vote_e votes);
    unique case (votes)
      VOTE_3:  return vote_cnt_t'(3);
      VOTE_5:  return vote_cnt_t'(5);
      default: return vote_cnt_t'(1);
    endcase
  endfunction

  function automatic vote_cnt_t vote_threshold(input vote_e votes);
    unique case (votes)
      VOTE_3:  return vote_cnt_t'(2);
      VOTE_5:  return vote_cnt_t'(3);
      default: return vote_cnt_t'(1);
    endcase
  endfunction

  function automatic logic main_or_spare(input logic [PSECT_W-1:0] psect);
    return psect < PSECT_W'(PSECT_INFO_BASE);
  endfunction

  function automatic maddr_t pair_line(input maddr_t addr, input logic second);
    maddr_t line_addr;
    line_addr         = addr;
    line_addr.line[0] = second;
    return line_addr;
  endfunction

  logic mode_bch;

  assign mode_bch = (mode == MODE_BCH);

  // ---------------------------------------------------------------------------
  // Lower client requests as arrays
  // ---------------------------------------------------------------------------
  logic     [SLOTS-1:0] lo_valid;
  logic     [SLOTS-1:0] lo_ready;
  bank_op_e [SLOTS-1:0] lo_op;
  maddr_t   [SLOTS-1:0] lo_addr;
  ref_t     [SLOTS-1:0] lo_ref;
  vote_e    [SLOTS-1:0] lo_votes;
  logic     [SLOTS-1:0] lo_ask_pair;

  assign lo_valid[SLOTS-1:NUM_CLIENTS]    = '0;
  assign lo_op[SLOTS-1:NUM_CLIENTS]       = '{default: OP_READ};
  assign lo_addr[SLOTS-1:NUM_CLIENTS]     = '0;
  assign lo_ref[SLOTS-1:NUM_CLIENTS]      = '0;
  assign lo_votes[SLOTS-1:NUM_CLIENTS]    = '{default: VOTE_1};
  assign lo_ask_pair[SLOTS-1:NUM_CLIENTS] = '0;

  assign lo_valid[CL_HOST]                = 1'b0;
  assign lo_op[CL_HOST]                   = OP_READ;
  assign lo_addr[CL_HOST]                 = '0;
  assign lo_ref[CL_HOST]                  = '0;
  assign lo_votes[CL_HOST]                = VOTE_1;
  assign lo_ask_pair[CL_HOST]             = 1'b0;

  assign lo_valid[CL_PE]                  = pe_rd.req_valid;
  assign lo_op[CL_PE]                     = pe_rd.req_op;
  assign lo_addr[CL_PE]                   = pe_rd.req_addr;
  assign lo_ref[CL_PE]                    = pe_rd.req_ref;
  assign lo_votes[CL_PE]                  = pe_rd.req_votes;
  assign lo_ask_pair[CL_PE]               = pe_rd.req_pair;

  assign lo_valid[CL_REC]                 = rec_rd.req_valid;
  assign lo_op[CL_REC]                    = OP_READ;
  assign lo_addr[CL_REC]                  = rec_rd.req_addr;
  assign lo_ref[CL_REC]                   = rec_rd.req_ref;
  assign lo_votes[CL_REC]                 = rec_rd.req_votes;
  assign lo_ask_pair[CL_REC]              = rec_rd.req_pair;

  assign lo_valid[CL_REPAIR]              = repair_rd.req_valid;
  assign lo_op[CL_REPAIR]                 = OP_READ;
  assign lo_addr[CL_REPAIR]               = repair_rd.req_addr;
  assign lo_ref[CL_REPAIR]                = repair_rd.req_ref;
  assign lo_votes[CL_REPAIR]              = repair_rd.req_votes;
  assign lo_ask_pair[CL_REPAIR]           = repair_rd.req_pair;

  assign lo_valid[CL_BIST]                = bist_rd.req_valid;
  assign lo_op[CL_BIST]                   = OP_READ;
  assign lo_addr[CL_BIST]                 = bist_rd.req_addr;
  assign lo_ref[CL_BIST]                  = bist_rd.req_ref;
  assign lo_votes[CL_BIST]                = bist_rd.req_votes;
  assign lo_ask_pair[CL_BIST]             = bist_rd.req_pair;

  assign lo_valid[CL_TEST]                = test_rd.req_valid;
  assign lo_op[CL_TEST]                   = OP_READ;
  assign lo_addr[CL_TEST]                 = test_rd.req_addr;
  assign lo_ref[CL_TEST]                  = test_rd.req_ref;
  assign lo_votes[CL_TEST]                = test_rd.req_votes;
  assign lo_ask_pair[CL_TEST]             = test_rd.req_pair;

  // A main or spare read in BCH mode is a pair when asked for, and a raw
  // line otherwise.
  logic [SLOTS-1:0] lo_pair;
  logic [SLOTS-1:0] lo_raw;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      lo_pair[c] = mode_bch & main_or_spare(lo_addr[c].psect) & lo_ask_pair[c];
      lo_raw[c]  = mode_bch & main_or_spare(lo_addr[c].psect) & ~lo_ask_pair[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate among the lower clients
  // ---------------------------------------------------------------------------
  logic                   fast_ok_q;
  logic                   ready_q;
  group_cnt_t             group_count_q;
  client_e                group_client_q;

  logic                   group_active;
  client_e                pick;
  logic                   pick_taken;
  logic       [SLOTS-1:0] pick_sel;
  bank_op_e               cand_op;
  ref_t                   cand_ref;
  vote_e                  cand_votes;
  logic                   cand_read;
  logic                   cand_pair;

  assign group_active = (group_count_q != '0);

  // A started vote group keeps the bank until its last read so that its
  // partial counts are never mixed with another client's reads.
  always_comb begin
    pick = CL_PE;
    for (int c = NUM_CLIENTS - 1; c > int'(CL_HOST); c--) begin
      if (lo_valid[c]) begin
        pick = client_e'(c);
      end
    end
    if (group_active) begin
      pick = group_client_q;
    end
  end

  // The same pick as a one-hot select, taken from the requests directly. The
  // issue terms are computed per client and selected last, which keeps one
  // client's request off the path to another client's ready.
  always_comb begin
    pick_sel   = '0;
    pick_taken = 1'b0;
    for (int c = int'(CL_PE); c < NUM_CLIENTS; c++) begin
      pick_sel[c] = lo_valid[c] & ~pick_taken;
      pick_taken  = pick_taken | lo_valid[c];
    end
    if (!pick_taken) begin
      pick_sel[CL_PE] = 1'b1;
    end
    if (group_active) begin
      for (int c = 0; c < SLOTS; c++) begin
        pick_sel[c] = (group_client_q == client_e'(c));
      end
    end
  end

  // per-client request kind and code compare
  logic [SLOTS-1:0] lo_read;
  logic [SLOTS-1:0] lo_pulse;
  logic [SLOTS-1:0] lo_read_pair;
  logic [SLOTS-1:0] lo_at_code;
  logic             cand_at_code;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      lo_read[c]      = lo_valid[c] & (lo_op[c] == OP_READ);
      lo_pulse[c]     = lo_valid[c] & (lo_op[c] != OP_READ);
      lo_read_pair[c] = lo_pair[c] & (lo_op[c] == OP_READ);
      lo_at_code[c]   = (lo_ref[c] == ref_code);
    end
  end

  assign cand_op      = lo_op[pick];
  assign cand_ref     = lo_ref[pick];
  assign cand_votes   = lo_votes[pick];
  assign cand_read    = |(pick_sel & lo_read);
  assign cand_pair    = |(pick_sel & lo_read_pair);
  assign cand_at_code = |(pick_sel & lo_at_code);

  // ---------------------------------------------------------------------------
  // Pair in flight
  // ---------------------------------------------------------------------------
  // A pair holds the bank from its first issue to the capture of its last
  // read. Each later read is issued in the capture cycle of the one before,
  // except with RD_WAIT below 2, where the capture falls in the strobe cycle
  // and a second strobe in the next cycle would merge with the first.
  logic   pair_q;
  logic   pair_host_q;
  logic   pair_issued_q;
  logic   pair_select_q;
  maddr_t pair_addr_q;
  logic   chain_ok;
  logic   fast_pair;
  logic   held_pair;

  assign chain_ok  = capture_now & (cfg.rd_wait > RD_WAIT_W'(1));
  assign fast_pair = mode_bch & main_or_spare(host.fast_addr.psect);
  assign held_pair = mode_bch & main_or_spare(host.req_addr.psect);
  assign fast_addr = fast_pair ? pair_line(host.fast_addr, 1'b0) : host.fast_addr;
  assign pair_busy = pair_q;

  // ---------------------------------------------------------------------------
  // Host priority and the starvation bound
  // ---------------------------------------------------------------------------
  logic    [SLOTS-1:0][PREEMPT_W-1:0] preempt_q;
  logic                               preempt_armed_q;
  client_e                            preempt_client_q;
  logic                               host_owed_q;
  logic                               host_next;
  logic                               pulse_busy;
  logic    [SLOTS-1:0]                lo_protect;
  logic    [SLOTS-1:0]                lo_host_wins;
  logic                               host_wins;

  assign pulse_busy   = ~pulse_idle;
  assign host_pending = host.req_valid & ready;

  // A limit of 0 protects every lower read, so a lower read or group that
  // ends while the host waits hands the bank to the host before any other.
  assign host_next = host_owed_q & (cfg.preempt_limit == '0);

  // A client preempted preempt_limit times in a row goes ahead of the host
  // for one read or vote group. Pulses leave the macro to the host alone.
  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      lo_protect[c]   = lo_read[c] & ~pulse_busy & ~host_next & (preempt_q[c] >= cfg.preempt_limit);
      lo_host_wins[c] = host_pending & ~lo_protect[c] & ~pair_q;
    end
  end

  assign host_wins = |(pick_sel & lo_host_wins);

  // ---------------------------------------------------------------------------
  // Reference code
  // ---------------------------------------------------------------------------
  logic             at_nominal;
  logic             nominal_forced;
  logic [SLOTS-1:0] lo_want_nominal;
  logic [SLOTS-1:0] lo_want_moves;
  logic [SLOTS-1:0] lo_change_now;
  logic             want_nominal;
  logic             change_now;

  assign at_nominal = (ref_code == cfg.nominal_ref);
  assign nominal_forced = settle_timeout | pulse_busy | (pair_q & pair_host_q);

  // A code already applied but neither settled nor settling, as after reset
  // or a time-out, is driven again to restart the settle.
  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      lo_want_nominal[c] = nominal_forced | lo_host_wins[c] | ~lo_read[c];
      lo_want_moves[c]   = lo_want_nominal[c] ? ~at_nominal : ~lo_at_code[c];
      lo_change_now[c]   = ~fast_ok_q & ~rd_busy & (lo_want_moves[c] | (~settled & ~settling));
    end
  end

  assign want_nominal = |(pick_sel & lo_want_nominal);
  assign change_now   = |(pick_sel & lo_change_now);

  assign code_change  = change_now;
  assign code_next    = want_nominal ? cfg.nominal_ref : cand_ref;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic                   host_issue;
  logic                   host_next_issue;
  logic                   lo_issue;
  logic                   lo_chain;
  logic                   timeout_accept;
  logic                   hv_reject;
  logic                   preempt_hit;
  logic                   host_settle_error;
  logic                   pair_settle_error;
  group_cnt_t             group_next;
  group_cnt_t             line_votes;
  logic                   group_last;
  logic                   line_second;
  logic                   line_first;
  logic                   line_last;
  maddr_t                 sector_addr;
  maddr_t                 host_first_addr;
  maddr_t                 lo_line_addr;
  logic       [SLOTS-1:0] lo_issue_ok;
  logic       [SLOTS-1:0] lo_pulse_ok;
  logic       [SLOTS-1:0] lo_hv_reject;
  logic       [SLOTS-1:0] lo_timeout;
  group_cnt_t [SLOTS-1:0] lo_line_votes;
  group_cnt_t [SLOTS-1:0] lo_group_total;
  logic       [SLOTS-1:0] lo_group_last;
  logic       [SLOTS-1:0] lo_done;

  assign host_issue = host_wins
                    & ~code_pending
                    & ~rd_busy
                    & (pulse_idle | suspended)
                    & settled
                    & at_nominal;

  // Line 2k + 1 of a host pair is read at the nominal code in force at its
  // issue, after a settle when the code moved since line 2k.
  assign host_next_issue = pair_q
                         & pair_host_q
                         & ~pair_issued_q
                         & (~rd_busy | chain_ok)
                         & ~code_pending
                         & (pulse_idle | suspended)
                         & settled
                         & at_nominal;

  assign lo_chain = pair_q & ~pair_host_q & ~pair_issued_q & chain_ok;

  // reads of a pair: line 2k V times, then line 2k + 1 V times
  assign group_next = group_count_q + 1'b1;

  // Lower clients never act while fast_ok is high, because the host may
  // strobe in that cycle and fast_strobe is too late to gate them. A lower
  // request clears fast_ok for the next cycle. A host pair keeps the bank
  // while its second read waits for a settle or for RD_WAIT below 2.
  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      lo_issue_ok[c] = ~fast_ok_q
                     & ~lo_host_wins[c]
                     & ~(pair_q & pair_host_q)
                     & lo_read[c]
                     & (~rd_busy | lo_chain)
                     & pulse_idle
                     & settled
                     & lo_at_code[c]
                     & ~lo_change_now[c];

      lo_pulse_ok[c] = ~fast_ok_q
                     & ~lo_host_wins[c]
                     & ~pair_q
                     & lo_pulse[c]
                     & ~rd_busy
                     & pulse_idle
                     & hv_up
                     & ~hv_fail;

      lo_hv_reject[c] = ~fast_ok_q & lo_pulse[c] & pulse_idle & hv_fail;
      lo_timeout[c] = settle_timeout & lo_read[c] & lo_at_code[c];

      lo_line_votes[c] = group_cnt_t'(vote_total(lo_votes[c]));
      lo_group_total[c] = lo_read_pair[c] ? lo_line_votes[c] << 1 : lo_line_votes[c];
      lo_group_last[c] = (group_next >= lo_group_total[c]);

      lo_done[c] = (lo_issue_ok[c] & lo_group_last[c]) | lo_timeout[c] | lo_pulse_ok[c] | lo_hv_reject[c];
    end
  end

  assign lo_issue = |(pick_sel & lo_issue_ok);
  assign pulse_start = |(pick_sel & lo_pulse_ok);
  assign hv_reject = |(pick_sel & lo_hv_reject);
  assign timeout_accept = |(pick_sel & lo_timeout);
  assign group_last = |(pick_sel & lo_group_last);
  assign line_votes = lo_line_votes[pick];

  // A request that ends by settle time-out in this cycle is not preempted.
  assign preempt_hit = change_now
                     & host_wins
                     & ~timeout_accept
                     & ~pulse_busy
                     & cand_read
                     & cand_at_code
                     & ~at_nominal;

  // A host read waiting on a nominal code that timed out ends with an error,
  // and the code is driven again for the next read.
  assign host_settle_error = host_pending & settle_timeout & at_nominal;
  assign pair_settle_error = pair_q & pair_host_q & ~pair_issued_q & settle_timeout & at_nominal;

  assign line_second = cand_pair & (group_count_q >= line_votes);
  assign line_first = ~group_active | (cand_pair & (group_count_q == line_votes));
  assign line_last = group_last | (cand_pair & (group_next == line_votes));

  assign host_first_addr = held_pair ? pair_line(host.req_addr, 1'b0) : host.req_addr;
  assign lo_line_addr = cand_pair ? pair_line(lo_addr[pick], line_second) : lo_addr[pick];

  assign rd_issue = host_issue | host_next_issue | lo_issue;

  always_comb begin
    if (host_next_issue) begin
      rd_addr = pair_line(pair_addr_q, 1'b1);
    end else if (host_issue) begin
      rd_addr = host_first_addr;
    end else begin
      rd_addr = lo_line_addr;
    end
  end

  assign pulse_erase = (cand_op == OP_ERASE);
  assign sector_addr = '{psect: pe_rd.req_addr.psect, line: '0};
  assign pulse_addr = pulse_erase ? sector_addr : pe_rd.req_addr;
  assign pulse_mask = pe_rd.req_mask;

  assign hv_want = pe_rd.req_valid & (pe_rd.req_op != OP_READ);
  assign hv_want_erase = (pe_rd.req_op == OP_ERASE);

  // A client's ready is its own done term under the one-hot pick.
  assign lo_ready = pick_sel & lo_done;

  // ---------------------------------------------------------------------------
  // Pair state
  // ---------------------------------------------------------------------------
  logic pair_start;
  logic pair_end;
  logic pair_stays;
  logic pair_next;

  assign pair_start = (host.fast_strobe & fast_pair)
                    | (host_issue & held_pair)
                    | (lo_issue & cand_pair & ~group_active);
  assign pair_end = pair_q & pair_issued_q & capture_now;
  assign pair_stays = (host_issue & held_pair)
                    | (lo_issue & cand_pair & ~group_active)
                    | (pair_q & ~pair_end & ~pair_settle_error & ~(timeout_accept & ~pair_host_q));
  assign pair_next = pair_stays | (host.fast_strobe & fast_pair);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_q        <= 1'b0;
      pair_host_q   <= 1'b0;
      pair_issued_q <= 1'b0;
    end else begin
      pair_q <= pair_next;
      if (pair_start) begin
        pair_host_q   <= ~lo_issue;
        pair_issued_q <= 1'b0;
      end else if (host_next_issue || (lo_issue && group_last)) begin
        pair_issued_q <= 1'b1;
      end
    end
  end

  // Address and line of a host pair, kept for its second read. The held read
  // keeps the physical sector of its first strobe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_addr_q   <= '0;
      pair_select_q <= 1'b0;
    end else if (host.fast_strobe) begin
      pair_addr_q   <= host.fast_addr;
      pair_select_q <= host.fast_addr.line[0];
    end else if (host_issue) begin
      pair_addr_q   <= host.req_addr;
      pair_select_q <= host.req_addr.line[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Group, preemption and read-in-flight state
  // ---------------------------------------------------------------------------
  rd_tag_t rd_tag_q;
  rd_tag_t cap_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_q  <= '0;
      group_client_q <= CL_PE;
    end else if (timeout_accept || (lo_issue && group_last)) begin
      group_count_q <= '0;
    end else if (lo_issue) begin
      group_count_q  <= group_next;
      group_client_q <= pick;
    end
  end

  // A preemption counts once the host read that caused it issues, so the
  // host read that reaches the limit is still served.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preempt_q        <= '0;
      preempt_armed_q  <= 1'b0;
      preempt_client_q <= CL_PE;
      host_owed_q      <= 1'b0;
    end else begin
      for (int c = 0; c < SLOTS; c++) begin
        if (lo_ready[c]) begin
          preempt_q[c] <= '0;
        end else if (preempt_armed_q && host_issue && (preempt_client_q == client_e'(c)) &&
                     (preempt_q[c] != '1)) begin
          preempt_q[c] <= preempt_q[c] + 1'b1;
        end
      end

      if (preempt_hit) begin
        preempt_armed_q  <= 1'b1;
        preempt_client_q <= pick;
      end else if (host_issue || lo_ready[preempt_client_q]) begin
        preempt_armed_q <= 1'b0;
      end

      host_owed_q <= host_pending & ~host_issue & (host_owed_q | (|lo_ready));
    end
  end

  // The host strobe bypasses the arbiter, so its tag is loaded straight from
  // fast_strobe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_tag_q <= '{
          host: 1'b0,
          client: CL_PE,
          first: 1'b1,
          last: 1'b1,
          threshold: vote_cnt_t'(1),
          pair: 1'b0,
          second: 1'b0,
          raw: 1'b0
      };
    end else if (host.fast_strobe || host_issue || host_next_issue) begin
      rd_tag_q <= '{
          host: 1'b1,
          client: CL_HOST,
          first: 1'b1,
          last: 1'b1,
          threshold: vote_cnt_t'(1),
          pair: host_next_issue | (host.fast_strobe ? fast_pair : held_pair),
          second: host_next_issue,
          raw: 1'b0
      };
    end else if (lo_issue) begin
      rd_tag_q <= '{
          host: 1'b0,
          client: pick,
          first: line_first,
          last: line_last,
          threshold: vote_threshold(cand_votes),
          pair: cand_pair,
          second: line_second,
          raw: lo_raw[pick]
      };
    end
  end

  // A pair issues its next read on the capture edge, so the captured read
  // keeps its own tag.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_tag_q <= '0;
    end else if (capture_now) begin
      cap_tag_q <= rd_tag_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Fast path permission
  // ---------------------------------------------------------------------------
  logic lo_pending;

  assign lo_pending = (|lo_valid) | group_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_ok_q <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      ready_q <= ready;
      fast_ok_q <= ready
                 & ~code_pending
                 & ~rd_busy_next
                 & pulse_idle_next
                 & ~change_now
                 & settled_next
                 & at_nominal
                 & ~lo_pending
                 & ~pair_stays
                 & ~host.req_valid
                 & ~settle_timeout;
    end
  end

  // ---------------------------------------------------------------------------
  // Vote stage
  // ---------------------------------------------------------------------------
  vote_cnt_t [CODE_W-1:0] acc_q;
  vote_cnt_t [CODE_W-1:0] acc_sum;
  codeword_t              voted;

  always_comb begin
    for (int i = 0; i < CODE_W; i++) begin
      acc_sum[i] = (cap_tag_q.first ? vote_cnt_t'(0) : acc_q[i]) + vote_cnt_t'(capture[i]);
      voted[i]   = (acc_sum[i] >= cap_tag_q.threshold);
    end
  end

  // Counts are data and need no reset, because the first read of a group
  // ignores them.
  always_ff @(posedge clk) begin
    if (cap_valid && !cap_tag_q.host && !cap_tag_q.last) begin
      acc_q <= acc_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Status events without a read
  // ---------------------------------------------------------------------------
  logic      cap_use;
  logic      cap_pair;
  logic      timeout_ev_q;
  client_e   timeout_client_q;
  logic      pe_ev_q;
  bank_rsp_e pe_status_q;
  logic      timeout_inject;
  logic      pe_inject;
  logic      inject_free;

  assign cap_use        = cap_valid & (cap_tag_q.host | cap_tag_q.last) & ~cap_tag_q.pair;
  assign cap_pair       = cap_valid & cap_tag_q.last & cap_tag_q.pair;

  // An event waits while a pair outcome heads for the response register,
  // because both would reach the clients in the same cycle.
  assign inject_free    = ~cap_use & ~pair_out_valid;
  assign timeout_inject = timeout_ev_q & inject_free;
  assign pe_inject      = pe_ev_q & inject_free & ~timeout_ev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_ev_q     <= 1'b0;
      timeout_client_q <= CL_PE;
      pe_ev_q          <= 1'b0;
      pe_status_q      <= RSP_OK;
    end else begin
      if (timeout_accept) begin
        timeout_ev_q     <= 1'b1;
        timeout_client_q <= pick;
      end else if (timeout_inject) begin
        timeout_ev_q <= 1'b0;
      end

      if (pulse_done) begin
        pe_ev_q     <= 1'b1;
        pe_status_q <= pulse_status;
      end else if (hv_reject) begin
        pe_ev_q     <= 1'b1;
        pe_status_q <= RSP_HV_TIMEOUT;
      end else if (pe_inject) begin
        pe_ev_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder input
  // ---------------------------------------------------------------------------
  tag_t      in_tag;
  tag_t      out_tag;
  pair_tag_t pair_tag;
  pair_tag_t pair_flag_tag;
  pair_tag_t pair_out_tag_s;

  always_comb begin
    if (cap_use) begin
      in_tag = '{
          host: cap_tag_q.host,
          read: 1'b1,
          raw: cap_tag_q.raw,
          client: cap_tag_q.client,
          status: RSP_OK
      };
    end else if (timeout_ev_q) begin
      in_tag = '{
          host: 1'b0,
          read: 1'b0,
          raw: 1'b0,
          client: timeout_client_q,
          status: RSP_SETTLE_TIMEOUT
      };
    end else begin
      in_tag = '{host: 1'b0, read: 1'b0, raw: 1'b0, client: CL_PE, status: pe_status_q};
    end
  end

  assign pair_tag = '{
          host: cap_tag_q.host,
          client: cap_tag_q.client,
          second: cap_tag_q.host & pair_select_q
      };

  assign dec_in_valid = cap_use | timeout_inject | pe_inject;
  assign dec_in_code = cap_tag_q.host ? capture : voted;
  assign dec_in_tag = TAG_W'(in_tag);
  assign out_tag = tag_t'(dec_out_tag);

  assign pair_in_valid = cap_pair;
  assign pair_in_second = cap_tag_q.second;
  assign pair_in_tag = PAIR_TAG_W'(pair_tag);
  assign pair_flag_tag = pair_tag_t'(pair_out_tag);
  assign pair_out_tag_s = pair_tag_t'(pair_rsp_tag);

  // ---------------------------------------------------------------------------
  // Host outputs
  // ---------------------------------------------------------------------------
  // Pair flags come from the decoder's second stage, a cycle before the
  // response register, so the port can start ERROR with the return register.
  logic                    host_pair_flag;
  logic                    host_pair_data;
  line_t                   host_pair_line;
  cbr_bch_pkg::pair_code_t pair_rsp_flip;
  cbr_bch_pkg::pair_code_t pair_rsp_code;

  assign pair_rsp_flip      = pair_rsp_fix ? pair_rsp_roots : '0;
  assign pair_rsp_code      = pair_rsp_read ^ pair_rsp_flip;

  assign host_pair_flag     = pair_out_valid & pair_flag_tag.host;
  assign host_pair_data     = pair_rsp_valid & pair_out_tag_s.host;
  assign host_pair_line     = pair_rsp_code[pair_out_tag_s.second][DATA_W-1:0];

  assign host.ready         = ready_q;
  // fast_ok_q misses a code change in its first cycle, and the change-pending
  // flag masks it then. The codes load on the next edge, and the compare of
  // the applied code masks it from there. Every operand comes from flops,
  // which keeps the mask beside the HADDR lookup.
  assign host.fast_ok       = fast_ok_q & at_nominal & ~code_pending;
  assign host.req_ready     = host_issue;
  assign host.req_error     = host_settle_error | pair_settle_error;
  assign host.flag_valid    = (cap_use & cap_tag_q.host) | host_pair_flag;
  assign host.flag_single   = host_pair_flag ? (pair_out_bits != '0) : dec_s1_single;
  assign host.flag_double   = host_pair_flag ? pair_out_uncorrectable : dec_s1_double;
  assign host.flag_syndrome = host_pair_flag ? SYND_W'(pair_out_s1) : dec_s1_syndrome;
  assign host.flag_bits     = host_pair_flag ? pair_out_bits : {1'b0, dec_s1_single};
  assign host.flag_s3       = host_pair_flag ? SYND_W'(pair_out_s3) : '0;
  assign host.data_valid    = (dec_out_valid & out_tag.host) | host_pair_data;
  assign host.data          = host_pair_data ? host_pair_line : dec_out_data;
  assign host.invalidate    = invalidate;

  // ---------------------------------------------------------------------------
  // Client responses
  // ---------------------------------------------------------------------------
  logic      [      SLOTS-1:0] rsp_valid;
  bank_rsp_e                   rsp_status;
  codeword_t                   rsp_voted;
  line_t                       rsp_data;
  codeword_t                   rsp_code;
  logic                        rsp_single;
  logic                        rsp_double;
  logic      [     SYND_W-1:0] rsp_syndrome;
  codeword_t                   rsp_voted_hi;
  line_t                       rsp_data_hi;
  codeword_t                   rsp_code_hi;
  logic      [CORR_BITS_W-1:0] rsp_bits;
  logic      [     SYND_W-1:0] rsp_s3;
  codeword_t                   line_voted;
  logic                        line_single;
  logic                        line_double;

  always_comb begin
    rsp_valid = '0;
    if (dec_out_valid && !out_tag.host) begin
      rsp_valid[out_tag.client] = 1'b1;
    end
    if (pair_rsp_valid && !pair_out_tag_s.host) begin
      rsp_valid[pair_out_tag_s.client] = 1'b1;
    end
  end

  // The decoder returns the corrected codeword, the client wants the vote. A
  // raw line of a main or spare sector in BCH mode skips the correction.
  assign line_voted  = dec_out_code ^ dec_out_flip;
  assign line_single = dec_out_single & out_tag.read & ~out_tag.raw;
  assign line_double = dec_out_double & out_tag.read & ~out_tag.raw;

  always_comb begin
    if (pair_rsp_valid) begin
      rsp_status   = RSP_OK;
      rsp_voted    = pair_rsp_read[0];
      rsp_data     = pair_rsp_code[0][DATA_W-1:0];
      rsp_code     = pair_rsp_code[0];
      rsp_single   = (pair_rsp_bits != '0);
      rsp_double   = pair_rsp_uncorrectable;
      rsp_syndrome = SYND_W'(pair_rsp_s1);
      rsp_voted_hi = pair_rsp_read[1];
      rsp_data_hi  = pair_rsp_code[1][DATA_W-1:0];
      rsp_code_hi  = pair_rsp_code[1];
      rsp_bits     = pair_rsp_bits;
      rsp_s3       = SYND_W'(pair_rsp_s3);
    end else begin
      rsp_status   = out_tag.status;
      rsp_voted    = line_voted;
      rsp_data     = out_tag.raw ? line_voted[DATA_W-1:0] : dec_out_data;
      rsp_code     = out_tag.raw ? line_voted : dec_out_code;
      rsp_single   = line_single;
      rsp_double   = line_double;
      rsp_syndrome = out_tag.raw ? '0 : dec_out_syndrome;
      rsp_voted_hi = '0;
      rsp_data_hi  = '0;
      rsp_code_hi  = '0;
      rsp_bits     = {1'b0, line_single};
      rsp_s3       = '0;
    end
  end

  assign pe_rd.req_ready        = lo_ready[CL_PE];
  assign pe_rd.rsp_valid        = rsp_valid[CL_PE];
  assign pe_rd.rsp_status       = rsp_status;
  assign pe_rd.rsp_raw          = capture;
  assign pe_rd.rsp_voted        = rsp_voted;
  assign pe_rd.rsp_data         = rsp_data;
  assign pe_rd.rsp_single       = rsp_single;
  assign pe_rd.rsp_double       = rsp_double;
  assign pe_rd.rsp_syndrome     = rsp_syndrome;
  assign pe_rd.rsp_code         = rsp_code;
  assign pe_rd.rsp_voted_hi     = rsp_voted_hi;
  assign pe_rd.rsp_data_hi      = rsp_data_hi;
  assign pe_rd.rsp_code_hi      = rsp_code_hi;
  assign pe_rd.rsp_bits         = rsp_bits;
  assign pe_rd.rsp_s3           = rsp_s3;

  assign rec_rd.req_ready       = lo_ready[CL_REC];
  assign rec_rd.rsp_valid       = rsp_valid[CL_REC];
  assign rec_rd.rsp_status      = rsp_status;
  assign rec_rd.rsp_raw         = capture;
  assign rec_rd.rsp_voted       = rsp_voted;
  assign rec_rd.rsp_data        = rsp_data;
  assign rec_rd.rsp_single      = rsp_single;
  assign rec_rd.rsp_double      = rsp_double;
  assign rec_rd.rsp_syndrome    = rsp_syndrome;
  assign rec_rd.rsp_code        = rsp_code;
  assign rec_rd.rsp_voted_hi    = rsp_voted_hi;
  assign rec_rd.rsp_data_hi     = rsp_data_hi;
  assign rec_rd.rsp_code_hi     = rsp_code_hi;
  assign rec_rd.rsp_bits        = rsp_bits;
  assign rec_rd.rsp_s3          = rsp_s3;

  assign repair_rd.req_ready    = lo_ready[CL_REPAIR];
  assign repair_rd.rsp_valid    = rsp_valid[CL_REPAIR];
  assign repair_rd.rsp_status   = rsp_status;
  assign repair_rd.rsp_raw      = capture;
  assign repair_rd.rsp_voted    = rsp_voted;
  assign repair_rd.rsp_data     = rsp_data;
  assign repair_rd.rsp_single   = rsp_single;
  assign repair_rd.rsp_double   = rsp_double;
  assign repair_rd.rsp_syndrome = rsp_syndrome;
  assign repair_rd.rsp_code     = rsp_code;
  assign repair_rd.rsp_voted_hi = rsp_voted_hi;
  assign repair_rd.rsp_data_hi  = rsp_data_hi;
  assign repair_rd.rsp_code_hi  = rsp_code_hi;
  assign repair_rd.rsp_bits     = rsp_bits;
  assign repair_rd.rsp_s3       = rsp_s3;

  assign bist_rd.req_ready      = lo_ready[CL_BIST];
  assign bist_rd.rsp_valid      = rsp_valid[CL_BIST];
  assign bist_rd.rsp_status     = rsp_status;
  assign bist_rd.rsp_raw        = capture;
  assign bist_rd.rsp_voted      = rsp_voted;
  assign bist_rd.rsp_data       = rsp_data;
  assign bist_rd.rsp_single     = rsp_single;
  assign bist_rd.rsp_double     = rsp_double;
  assign bist_rd.rsp_syndrome   = rsp_syndrome;
  assign bist_rd.rsp_code       = rsp_code;
  assign bist_rd.rsp_voted_hi   = rsp_voted_hi;
  assign bist_rd.rsp_data_hi    = rsp_data_hi;
  assign bist_rd.rsp_code_hi    = rsp_code_hi;
  assign bist_rd.rsp_bits       = rsp_bits;
  assign bist_rd.rsp_s3         = rsp_s3;

  assign test_rd.req_ready      = lo_ready[CL_TEST];
  assign test_rd.rsp_valid      = rsp_valid[CL_TEST];
  assign test_rd.rsp_status     = rsp_status;
  assign test_rd.rsp_raw        = capture;
  assign test_rd.rsp_voted      = rsp_voted;
  assign test_rd.rsp_data       = rsp_data;
  assign test_rd.rsp_single     = rsp_single;
  assign test_rd.rsp_double     = rsp_double;
  assign test_rd.rsp_syndrome   = rsp_syndrome;
  assign test_rd.rsp_code       = rsp_code;
  assign test_rd.rsp_voted_hi   = rsp_voted_hi;
  assign test_rd.rsp_data_hi    = rsp_data_hi;
  assign test_rd.rsp_code_hi    = rsp_code_hi;
  assign test_rd.rsp_bits       = rsp_bits;
  assign test_rd.rsp_s3         = rsp_s3;

  // host slot of the client arrays, request fields a reader does not use,
  // and configuration fields used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{
    rsp_valid[CL_HOST],
    rsp_valid[SLOTS-1:NUM_CLIENTS],
    lo_ready[CL_HOST],
    lo_ready[SLOTS-1:NUM_CLIENTS],
    lo_pair[CL_HOST],
    lo_pair[SLOTS-1:NUM_CLIENTS],
    lo_raw[CL_HOST],
    lo_raw[SLOTS-1:NUM_CLIENTS],
    pair_flag_tag.client,
    pair_flag_tag.second,
    rec_rd.req_op,
    rec_rd.req_mask,
    repair_rd.req_op,
    repair_rd.req_mask,
    bist_rd.req_op,
    bist_rd.req_mask,
    test_rd.req_op,
    test_rd.req_mask,
    cfg
  };

endmodule
