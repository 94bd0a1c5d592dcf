// =============================================================================
// cbr_reg_raw.sv : raw test read command and its results
// =============================================================================

module cbr_reg_raw
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // register access, write committed in the request cycle
    input  logic              acc_valid,
    input  logic              acc_write,
    input  logic [ADDR_W-1:2] acc_addr,
    input  logic [      31:0] acc_wdata,
    input  logic [       3:0] acc_strb,
    input  logic              test_mode,
    output logic [      31:0] acc_rdata,

    // response, from each master's own address and data
    input  logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input  logic [MASTERS-1:0]             master_write,
    input  logic [MASTERS-1:0][      31:0] master_wdata,
    input  logic [MASTERS-1:0][       3:0] master_strb,
    output logic [MASTERS-1:0]             master_hit,
    output logic [MASTERS-1:0]             master_error,

    // bank read clients
    cbr_bank_if.client raw_0,
    cbr_bank_if.client raw_1,

    // state
    input  logic [NUM_BANKS-1:0] bank_ready,
    output logic                 raw_busy
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_WORDS = DATA_W / 32;
  localparam int unsigned CODE_WORDS = (CODE_W + 31) / 32;

  localparam logic [5:0] RAW_WINDOW = 6'b001000;  // 0x200 to 0x23f
  localparam logic [3:0] RAW_ADDR_INDEX = 4'd0;
  localparam logic [3:0] RAW_CTRL_INDEX = 4'd1;
  localparam logic [3:0] RAW_STATUS_INDEX = 4'd2;
  localparam logic [3:0] RAW_DATA_INDEX = 4'd3;
  localparam logic [3:0] RAW_CORR_INDEX = 4'd8;

  // field positions
  localparam int unsigned ADDR_SECT_LSB = 16;
  localparam int unsigned RAW_BANK_BIT = 28;
  localparam int unsigned RAW_VOTES_LSB = 8;
  localparam int unsigned RAW_START_BIT = 16;
  localparam logic [1:0] VOTES_INVALID = 2'd3;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Interface bundles as bank arrays
  // ---------------------------------------------------------------------------
  logic      [NUM_BANKS-1:0]             raw_req_ready;
  logic      [NUM_BANKS-1:0]             raw_rsp_valid;
  bank_rsp_e [NUM_BANKS-1:0]             raw_rsp_status;
  codeword_t [NUM_BANKS-1:0]             raw_rsp_voted;
  line_t     [NUM_BANKS-1:0]             raw_rsp_data;
  logic      [NUM_BANKS-1:0]             raw_rsp_single;
  logic      [NUM_BANKS-1:0]             raw_rsp_double;
  logic      [NUM_BANKS-1:0][SYND_W-1:0] raw_rsp_syndrome;

  logic      [NUM_BANKS-1:0]             raw_req_valid;
  maddr_t                                raw_req_addr;
  ref_t                                  raw_req_ref;
  vote_e                                 raw_req_votes;

  assign raw_req_ready[0]    = raw_0.req_ready;
  assign raw_req_ready[1]    = raw_1.req_ready;
  assign raw_rsp_valid[0]    = raw_0.rsp_valid;
  assign raw_rsp_valid[1]    = raw_1.rsp_valid;
  assign raw_rsp_status[0]   = raw_0.rsp_status;
  assign raw_rsp_status[1]   = raw_1.rsp_status;
  assign raw_rsp_voted[0]    = raw_0.rsp_voted;
  assign raw_rsp_voted[1]    = raw_1.rsp_voted;
  assign raw_rsp_data[0]     = raw_0.rsp_data;
  assign raw_rsp_data[1]     = raw_1.rsp_data;
  assign raw_rsp_single[0]   = raw_0.rsp_single;
  assign raw_rsp_single[1]   = raw_1.rsp_single;
  assign raw_rsp_double[0]   = raw_0.rsp_double;
  assign raw_rsp_double[1]   = raw_1.rsp_double;
  assign raw_rsp_syndrome[0] = raw_0.rsp_syndrome;
  assign raw_rsp_syndrome[1] = raw_1.rsp_syndrome;

  assign raw_0.req_valid     = raw_req_valid[0];
  assign raw_0.req_op        = OP_READ;
  assign raw_0.req_addr      = raw_req_addr;
  assign raw_0.req_ref       = raw_req_ref;
  assign raw_0.req_votes     = raw_req_votes;
  assign raw_0.req_mask      = '0;
  assign raw_0.req_pair      = 1'b0;
  assign raw_1.req_valid     = raw_req_valid[1];
  assign raw_1.req_op        = OP_READ;
  assign raw_1.req_addr      = raw_req_addr;
  assign raw_1.req_ref       = raw_req_ref;
  assign raw_1.req_votes     = raw_req_votes;
  assign raw_1.req_mask      = '0;
  assign raw_1.req_pair      = 1'b0;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic       acc_hit;
  logic       acc_error;
  logic       acc_store;
  logic       raw_window_hit;
  logic [3:0] raw_index;

  assign acc_store      = acc_valid && acc_write && !acc_error;
  assign raw_window_hit = acc_addr[11:6] == RAW_WINDOW;
  assign raw_index      = acc_addr[5:2];

  // ---------------------------------------------------------------------------
  // Raw read
  // ---------------------------------------------------------------------------
  logic      [ LINE_W-1:0]       raw_line;
  logic      [PSECT_W-1:0]       raw_sect;
  logic      [ BANK_W-1:0]       raw_bank;
  ref_t                          raw_ref;
  logic      [        1:0]       raw_votes;
  logic                          raw_waiting;
  logic      [ BANK_W-1:0]       raw_active_bank;
  logic                          raw_done;
  logic                          raw_single;
  logic                          raw_double;
  bank_rsp_e                     raw_status;
  logic      [ SYND_W-1:0]       raw_syndrome;
  codeword_t                     raw_voted;
  line_t                         raw_corrected;

  logic                          raw_hit;
  logic      [       31:0]       raw_rdata;
  logic                          raw_read_only;
  logic                          raw_start_request;
  logic                          raw_refuse;
  logic                          raw_start;
  logic                          raw_ended;
  logic                          raw_write;
  logic      [       31:0]       raw_addr_word;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [       31:0]       raw_ctrl_word;  // only the field bits are kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        7:0][31:0] raw_voted_words;
  logic      [        3:0][31:0] raw_corrected_words;

  assign raw_busy            = |raw_req_valid || raw_waiting;
  // Word arrays of 2^n entries keep the register index inside the array
  assign raw_voted_words     = 256'(raw_voted);
  assign raw_corrected_words = raw_corrected;

  always_comb begin
    raw_hit       = 1'b0;
    raw_rdata     = '0;
    raw_read_only = 1'b1;
    if (raw_window_hit) begin
      raw_hit = 1'b1;
      if (raw_index == RAW_ADDR_INDEX) begin
        raw_rdata[LINE_W-1:0]             = raw_line;
        raw_rdata[ADDR_SECT_LSB+:PSECT_W] = raw_sect;
        raw_rdata[RAW_BANK_BIT]           = raw_bank;
        raw_read_only                     = 1'b0;
      end else if (raw_index == RAW_CTRL_INDEX) begin
        raw_rdata[REF_W-1:0]        = raw_ref;
        raw_rdata[RAW_VOTES_LSB+:2] = raw_votes;
        raw_read_only               = 1'b0;
      end else if (raw_index == RAW_STATUS_INDEX) begin
        raw_rdata[0] = raw_busy;
        // results read as cleared from the start until the read ends
        if (!raw_busy) begin
          raw_rdata[1]     = raw_done;
          raw_rdata[2]     = raw_single;
          raw_rdata[3]     = raw_double;
          raw_rdata[5:4]   = raw_status;
          raw_rdata[24:16] = raw_syndrome;
        end
      end else if (raw_index >= RAW_DATA_INDEX && raw_index < RAW_DATA_INDEX + 4'(CODE_WORDS)) begin
        raw_rdata = raw_voted_words[3'(raw_index-RAW_DATA_INDEX)];
      end else if (raw_index >= RAW_CORR_INDEX && raw_index < RAW_CORR_INDEX + 4'(DATA_WORDS)) begin
        raw_rdata = raw_corrected_words[2'(raw_index-RAW_CORR_INDEX)];
      end else begin
        raw_hit = 1'b0;
      end
    end
  end

  assign raw_addr_word = merge(
      {3'd0, raw_bank, 3'd0, raw_sect, 7'd0, raw_line}, acc_wdata, acc_strb
  );
  assign raw_ctrl_word = merge({22'd0, raw_votes, raw_ref}, acc_wdata, acc_strb);
  assign raw_start_request = acc_valid && acc_write && raw_window_hit &&
                             raw_index == RAW_CTRL_INDEX && acc_strb[2] && acc_wdata[RAW_START_BIT];
  assign raw_refuse = raw_start_request &&
                      (raw_busy || !bank_ready[raw_bank] ||
                       raw_ctrl_word[RAW_VOTES_LSB+:2] == VOTES_INVALID ||
                       raw_sect > PSECT_W'(PSECT_LAST));
  assign raw_write = acc_store && raw_window_hit;
  assign raw_start = raw_start_request && !acc_error;
  assign raw_ended = raw_waiting && raw_rsp_valid[raw_active_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_line  <= '0;
      raw_sect  <= '0;
      raw_bank  <= '0;
      raw_ref   <= NOMINAL_REF_RESET;
      raw_votes <= '0;
    end else if (raw_write) begin
      if (raw_index == RAW_ADDR_INDEX) begin
        raw_line <= raw_addr_word[LINE_W-1:0];
        raw_sect <= raw_addr_word[ADDR_SECT_LSB+:PSECT_W];
        raw_bank <= raw_addr_word[RAW_BANK_BIT];
      end
      if (raw_index == RAW_CTRL_INDEX) begin
        raw_ref   <= raw_ctrl_word[REF_W-1:0];
        raw_votes <= raw_ctrl_word[RAW_VOTES_LSB+:2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_req_valid   <= '0;
      raw_req_addr    <= '0;
      raw_req_ref     <= '0;
      raw_req_votes   <= VOTE_1;
      raw_waiting     <= 1'b0;
      raw_active_bank <= '0;
    end else begin
      // The fields follow any start request of an idle slot, refused or not,
      // because they are only used with a valid request. This keeps the
      // refusal logic off their enables.
      if (raw_start_request && !raw_busy) begin
        raw_req_addr    <= '{psect: raw_sect, line: raw_line};
        raw_req_ref     <= raw_ctrl_word[REF_W-1:0];
        raw_req_votes   <= vote_e'(raw_ctrl_word[RAW_VOTES_LSB+:2]);
        raw_active_bank <= raw_bank;
      end

      if (raw_start) begin
        raw_req_valid[raw_bank] <= 1'b1;
      end

      if (|(raw_req_valid & raw_req_ready)) begin
        raw_req_valid <= '0;
        raw_waiting   <= 1'b1;
      end

      if (raw_ended) begin
        raw_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_done      <= 1'b0;
      raw_single    <= 1'b0;
      raw_double    <= 1'b0;
      raw_status    <= RSP_OK;
      raw_syndrome  <= '0;
      raw_voted     <= '0;
      raw_corrected <= '0;
    end else if (raw_ended) begin
      raw_done      <= 1'b1;
      raw_single    <= raw_rsp_single[raw_active_bank];
      raw_double    <= raw_rsp_double[raw_active_bank];
      raw_status    <= raw_rsp_status[raw_active_bank];
      raw_syndrome  <= raw_rsp_syndrome[raw_active_bank];
      raw_voted     <= raw_rsp_voted[raw_active_bank];
      raw_corrected <= raw_rsp_data[raw_active_bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign acc_hit = raw_hit;
  assign acc_rdata = raw_rdata;

  // errors are decided before any store, so a refused access changes nothing
  assign acc_error = acc_valid && acc_hit &&
                     (!test_mode || (acc_write && raw_read_only) || raw_refuse);

  // Each master's hit and error are decoded again from its own address and
  // data, so the APB select meets only the response flops of the port.
  for (genvar master = 0; master < MASTERS; master++) begin : g_response
    logic [ADDR_W-1:2] addr;
    logic              window_hit;
    logic [       3:0] index;
    logic              hit;
    logic              read_only;
    logic              start_request;
    logic              refuse;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      31:0] ctrl_word;  // only the votes are checked
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr = master_addr[master];
    assign window_hit = addr[11:6] == RAW_WINDOW;
    assign index = addr[5:2];
    assign hit        = window_hit &&
                        (index == RAW_ADDR_INDEX || index == RAW_CTRL_INDEX ||
                         index == RAW_STATUS_INDEX ||
                         (index >= RAW_DATA_INDEX && index < RAW_DATA_INDEX + 4'(CODE_WORDS)) ||
                         (index >= RAW_CORR_INDEX && index < RAW_CORR_INDEX + 4'(DATA_WORDS)));
    assign read_only = !(index == RAW_ADDR_INDEX || index == RAW_CTRL_INDEX);

    assign ctrl_word = merge(
        {22'd0, raw_votes, raw_ref}, master_wdata[master], master_strb[master]
    );
    assign start_request = master_write[master] && window_hit && index == RAW_CTRL_INDEX &&
                           master_strb[master][2] && master_wdata[master][RAW_START_BIT];
    assign refuse        = start_request &&
                           (raw_busy || !bank_ready[raw_bank] ||
                            ctrl_word[RAW_VOTES_LSB+:2] == VOTES_INVALID ||
                            raw_sect > PSECT_W'(PSECT_LAST));

    assign master_hit[master] = hit;
    assign master_error[master] = hit && (!test_mode || (master_write[master] && read_only) || refuse);
  end

endmodule
