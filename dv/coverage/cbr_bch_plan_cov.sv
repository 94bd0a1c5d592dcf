// =============================================================================
// cbr_bch_plan_cov.sv : test plan cover points of the BCH bank mode
// =============================================================================

module cbr_bch_plan_cov
  import cbr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input ecc_mode_e mode,
    input logic      ready,

    // host pairs
    input logic fast_pair_strobe,
    input logic held_pair_issue,
    input logic host_pair_flag,
    input logic host_flag_double,

    // pairs of the lower clients
    input logic    client_issue,
    input logic    client_pair,
    input logic    client_group_active,
    input client_e client_pick,
    input vote_e   client_votes,
    input logic    pair_rsp_valid,
    input logic    pair_rsp_host,
    input client_e pair_rsp_client,
    input logic    pair_rsp_uncorrectable,

    // pair programs
    input logic                         pe_done,
    input logic                         pe_pair,
    input pe_status_e                   pe_status,
    input logic       [PULSE_CNT_W-1:0] pe_pulses,
    input logic       [PULSE_CNT_W-1:0] pe_pulses_hi,
    input logic                         repair_pe_done
);

  logic ready_q;
  logic client_pair_start;
  logic pair_rsp_client_valid;
  logic pair_program_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready;
    end
  end

  assign client_pair_start = client_issue && client_pair && !client_group_active;
  assign pair_rsp_client_valid = pair_rsp_valid && !pair_rsp_host;
  assign pair_program_ok = pe_done && pe_pair && pe_status == PE_OK;

  // boot
  c_boot_bch :
  cover property (@(posedge clk) disable iff (!rst_n) ready && !ready_q && mode == MODE_BCH);

  // host pair misses
  c_host_pair_fast :
  cover property (@(posedge clk) disable iff (!rst_n) fast_pair_strobe);
  c_host_pair_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_pair_issue);
  c_host_pair_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) host_pair_flag && host_flag_double);

  // client pairs
  c_client_pair_votes :
  cover property (@(posedge clk) disable iff (!rst_n) client_pair_start && client_votes != VOTE_1);
  c_golden_pair :
  cover property (@(posedge clk) disable iff (!rst_n) client_pair_start && client_pick == CL_BIST);
  c_golden_pair_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_rsp_client_valid && pair_rsp_client == CL_BIST && pair_rsp_uncorrectable);
  c_copy_pair_read :
  cover property (@(posedge clk) disable iff (!rst_n) client_pair_start && client_pick == CL_REPAIR);
  c_copy_pair_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_rsp_client_valid && pair_rsp_client == CL_REPAIR && pair_rsp_uncorrectable);

  // pair programs
  c_pair_program_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_program_ok && pe_pulses != '0 && pe_pulses_hi != '0);
  c_copy_pair_program :
  cover property (@(posedge clk) disable iff (!rst_n) pair_program_ok && repair_pe_done);

endmodule

// Both banks share the module name, so a point counts when either bank
// reaches it.
bind cbr_bank cbr_bch_plan_cov u_bch_plan_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mode                  (mode),
    .ready                 (ready),
    .fast_pair_strobe      (host.fast_strobe && u_bank_arb.fast_pair),
    .held_pair_issue       (u_bank_arb.host_issue && u_bank_arb.held_pair),
    .host_pair_flag        (u_bank_arb.host_pair_flag),
    .host_flag_double      (host.flag_double),
    .client_issue          (u_bank_arb.lo_issue),
    .client_pair           (u_bank_arb.cand_pair),
    .client_group_active   (u_bank_arb.group_active),
    .client_pick           (u_bank_arb.pick),
    .client_votes          (u_bank_arb.cand_votes),
    .pair_rsp_valid        (u_bank_arb.pair_rsp_valid),
    .pair_rsp_host         (u_bank_arb.pair_out_tag_s.host),
    .pair_rsp_client       (u_bank_arb.pair_out_tag_s.client),
    .pair_rsp_uncorrectable(u_bank_arb.pair_rsp_uncorrectable),
    .pe_done               (pe_cmd.done),
    .pe_pair               (u_pe_engine.pair),
    .pe_status             (pe_cmd.status),
    .pe_pulses             (pe_cmd.pulses),
    .pe_pulses_hi          (pe_cmd.pulses_hi),
    .repair_pe_done        (repair_pe.done)
);
