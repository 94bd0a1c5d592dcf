// =============================================================================
// cbr_repair_ports.sv : bank port selection of the repair engine
// =============================================================================

module cbr_repair_ports
  import cbr_pkg::*;
(
    input  logic                 busy,
    input  logic [   BANK_W-1:0] bank,
    input  logic [   BANK_W-1:0] cmd_bank,
    output logic [NUM_BANKS-1:0] port_on,

    // record store of the bank a new command names
    output logic         cmd_rec_ready,
    output logic         cmd_rec_busy,
    output logic         cmd_rec_error,
    output spare_table_t cmd_rec_table,

    // ports of the bank of the running command
    input  logic         req_valid,
    input  maddr_t       req_addr,
    input  ref_t         req_ref,
    input  logic         req_pair,
    output logic         req_ready,
    output logic         rsp_valid,
    output bank_rsp_e    rsp_status,
    output line_t        rsp_data,
    output line_t        rsp_data_hi,
    output logic         rsp_double,
    input  logic         pe_valid,
    input  pe_op_e       pe_op,
    input  maddr_t       pe_addr,
    input  line_t        pe_data,
    input  line_t        pe_data_hi,
    output logic         pe_ready,
    output logic         pe_done,
    output pe_status_e   pe_status,
    input  logic         rec_valid,
    input  spare_table_t rec_table,
    output logic         rec_ready,
    output logic         rec_done,
    output logic         rec_committed,

    cbr_bank_if.client rd_0,
    cbr_bank_if.client rd_1,
    cbr_pe_if.issuer   pe_0,
    cbr_pe_if.issuer   pe_1,
    cbr_rec_if.issuer  rec_0,
    cbr_rec_if.issuer  rec_1
);

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  assign port_on[0] = busy & (bank == BANK_W'(0));
  assign port_on[1] = busy & (bank == BANK_W'(1));

  // bank of a new command, for the refusal check and the resolution
  always_comb begin
    if (cmd_bank == BANK_W'(1)) begin
      cmd_rec_ready = rec_1.ready;
      cmd_rec_busy  = rec_1.busy;
      cmd_rec_error = rec_1.rec_error;
      cmd_rec_table = rec_1.table_;
    end else begin
      cmd_rec_ready = rec_0.ready;
      cmd_rec_busy  = rec_0.busy;
      cmd_rec_error = rec_0.rec_error;
      cmd_rec_table = rec_0.table_;
    end
  end

  // bank of the command in progress
  always_comb begin
    if (bank == BANK_W'(1)) begin
      req_ready     = rd_1.req_ready;
      rsp_valid     = rd_1.rsp_valid;
      rsp_status    = rd_1.rsp_status;
      rsp_data      = rd_1.rsp_data;
      rsp_data_hi   = rd_1.rsp_data_hi;
      rsp_double    = rd_1.rsp_double;
      pe_ready      = pe_1.cmd_ready;
      pe_done       = pe_1.done;
      pe_status     = pe_1.status;
      rec_ready     = rec_1.cmd_ready;
      rec_done      = rec_1.done;
      rec_committed = rec_1.committed;
    end else begin
      req_ready     = rd_0.req_ready;
      rsp_valid     = rd_0.rsp_valid;
      rsp_status    = rd_0.rsp_status;
      rsp_data      = rd_0.rsp_data;
      rsp_data_hi   = rd_0.rsp_data_hi;
      rsp_double    = rd_0.rsp_double;
      pe_ready      = pe_0.cmd_ready;
      pe_done       = pe_0.done;
      pe_status     = pe_0.status;
      rec_ready     = rec_0.cmd_ready;
      rec_done      = rec_0.done;
      rec_committed = rec_0.committed;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests, constant while not in use
  // ---------------------------------------------------------------------------
  assign rd_0.req_valid       = port_on[0] & req_valid;
  assign rd_0.req_op          = OP_READ;
  assign rd_0.req_addr        = port_on[0] ? req_addr : '0;
  assign rd_0.req_ref         = port_on[0] ? req_ref : '0;
  assign rd_0.req_votes       = VOTE_1;
  assign rd_0.req_mask        = '0;
  assign rd_0.req_pair        = port_on[0] & req_pair;

  assign rd_1.req_valid       = port_on[1] & req_valid;
  assign rd_1.req_op          = OP_READ;
  assign rd_1.req_addr        = port_on[1] ? req_addr : '0;
  assign rd_1.req_ref         = port_on[1] ? req_ref : '0;
  assign rd_1.req_votes       = VOTE_1;
  assign rd_1.req_mask        = '0;
  assign rd_1.req_pair        = port_on[1] & req_pair;

  assign pe_0.cmd_valid       = port_on[0] & pe_valid;
  assign pe_0.cmd_op          = port_on[0] ? pe_op : PE_PROG;
  assign pe_0.cmd_addr        = port_on[0] ? pe_addr : '0;
  assign pe_0.cmd_data        = port_on[0] ? pe_data : '0;
  assign pe_0.cmd_lsect_valid = 1'b0;
  assign pe_0.cmd_lsect       = '0;
  assign pe_0.cmd_data_hi     = port_on[0] ? pe_data_hi : '0;

  assign pe_1.cmd_valid       = port_on[1] & pe_valid;
  assign pe_1.cmd_op          = port_on[1] ? pe_op : PE_PROG;
  assign pe_1.cmd_addr        = port_on[1] ? pe_addr : '0;
  assign pe_1.cmd_data        = port_on[1] ? pe_data : '0;
  assign pe_1.cmd_lsect_valid = 1'b0;
  assign pe_1.cmd_lsect       = '0;
  assign pe_1.cmd_data_hi     = port_on[1] ? pe_data_hi : '0;

  assign rec_0.cmd_valid      = port_on[0] & rec_valid;
  assign rec_0.cmd_table      = port_on[0] ? rec_table : '0;
  assign rec_0.cmd_store      = 1'b0;
  assign rec_0.mode_wr_valid  = 1'b0;
  assign rec_0.mode_wr_data   = MODE_SECDED;

  assign rec_1.cmd_valid      = port_on[1] & rec_valid;
  assign rec_1.cmd_table      = port_on[1] ? rec_table : '0;
  assign rec_1.cmd_store      = 1'b0;
  assign rec_1.mode_wr_valid  = 1'b0;
  assign rec_1.mode_wr_data   = MODE_SECDED;

  // responses and state this engine has no use for
  logic unused_responses;
  assign unused_responses = ^{
    rd_0.rsp_raw,
    rd_0.rsp_voted,
    rd_0.rsp_single,
    rd_0.rsp_syndrome,
    rd_0.rsp_code,
    rd_0.rsp_voted_hi,
    rd_0.rsp_code_hi,
    rd_0.rsp_bits,
    rd_0.rsp_s3,
    rd_1.rsp_raw,
    rd_1.rsp_voted,
    rd_1.rsp_single,
    rd_1.rsp_syndrome,
    rd_1.rsp_code,
    rd_1.rsp_voted_hi,
    rd_1.rsp_code_hi,
    rd_1.rsp_bits,
    rd_1.rsp_s3,
    pe_0.busy,
    pe_0.pulses,
    pe_0.pulses_hi,
    pe_0.unverified,
    pe_0.unverified_hi,
    pe_1.busy,
    pe_1.pulses,
    pe_1.pulses_hi,
    pe_1.unverified,
    pe_1.unverified_hi,
    rec_0.error,
    rec_0.seq,
    rec_0.next_slot,
    rec_0.boot_rewrite,
    rec_1.error,
    rec_1.seq,
    rec_1.next_slot,
    rec_1.boot_rewrite,
    rec_0.mode_use,
    rec_0.mode_store,
    rec_1.mode_use,
    rec_1.mode_store
  };

endmodule
