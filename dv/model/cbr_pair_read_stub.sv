// =============================================================================
// cbr_pair_read_stub.sv : BCH pair reads in front of a bank port
// =============================================================================

module cbr_pair_read_stub
  import cbr_pkg::*;
  import cbr_ref_bch_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input ecc_mode_e mode,

    cbr_bank_if.arb    client,
    cbr_bank_if.client bank
);

  typedef enum {
    READ_LINE,
    READ_RAW,
    READ_PAIR_LOW,
    READ_PAIR_HIGH
  } read_kind_e;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A pair goes to the bank as line 2k and then line 2k + 1, with the same
  // code and votes. The client port waits while the second line is pending.
  read_kind_e kinds        [$];
  logic       second_valid;
  maddr_t     second_addr;
  ref_t       second_ref;
  vote_e      second_votes;
  int         pairs_issued;

  always_comb begin
    if (second_valid) begin
      bank.req_valid   = 1'b1;
      bank.req_op      = OP_READ;
      bank.req_addr    = second_addr;
      bank.req_ref     = second_ref;
      bank.req_votes   = second_votes;
      bank.req_mask    = '0;
      client.req_ready = 1'b0;
    end else begin
      bank.req_valid   = client.req_valid;
      bank.req_op      = client.req_op;
      bank.req_addr    = client.req_addr;
      bank.req_ref     = client.req_ref;
      bank.req_votes   = client.req_votes;
      bank.req_mask    = client.req_mask;
      client.req_ready = bank.req_ready;
    end
    bank.req_pair = 1'b0;
  end

  function automatic bit raw_sector(input maddr_t addr);
    return mode == MODE_BCH && int'(addr.psect) < int'(PSECT_INFO_BASE);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
      kinds.delete();
      pairs_issued = 0;
    end else if (second_valid) begin
      if (bank.req_ready) begin
        second_valid <= 1'b0;
        kinds.push_back(READ_PAIR_HIGH);
      end
    end else if (client.req_valid && bank.req_ready) begin
      if (client.req_pair) begin
        second_valid     <= 1'b1;
        second_addr      <= client.req_addr;
        second_addr.line <= client.req_addr.line + 1'b1;
        second_ref       <= client.req_ref;
        second_votes     <= client.req_votes;
        pairs_issued++;
        kinds.push_back(READ_PAIR_LOW);
      end else begin
        kinds.push_back(raw_sector(client.req_addr) ? READ_RAW : READ_LINE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // Answers leave one cycle after the bank's. A pair is decoded with the
  // reference BCH decoder from the two voted lines.
  bank_rsp_e low_status;
  codeword_t low_raw;
  codeword_t low_voted;

  always @(posedge clk) begin
    read_kind_e      kind;
    ref_bch_result_t result;
    client.rsp_valid <= 1'b0;
    if (rst_n && bank.rsp_valid) begin
      if (kinds.size() == 0) begin
        $error("pair stub: bank response with no read outstanding");
      end else begin
        kind = kinds.pop_front();
        case (kind)
          READ_PAIR_LOW: begin
            low_status <= bank.rsp_status;
            low_raw    <= bank.rsp_raw;
            low_voted  <= bank.rsp_voted;
          end

          READ_PAIR_HIGH: begin
            result = ref_bch_decode({bank.rsp_voted, low_voted});
            client.rsp_valid    <= 1'b1;
            client.rsp_status   <= (low_status != RSP_OK) ? low_status : bank.rsp_status;
            client.rsp_raw      <= low_raw;
            client.rsp_voted    <= low_voted;
            client.rsp_data     <= result.code[0][DATA_W-1:0];
            client.rsp_single   <= !result.uncorrectable && result.corrected != '0;
            client.rsp_double   <= result.uncorrectable;
            client.rsp_syndrome <= result.s1;
            client.rsp_code     <= result.code[0];
            client.rsp_voted_hi <= bank.rsp_voted;
            client.rsp_data_hi  <= result.code[1][DATA_W-1:0];
            client.rsp_code_hi  <= result.code[1];
            client.rsp_bits     <= result.corrected;
            client.rsp_s3       <= result.s3;
          end

          default: begin
            client.rsp_valid    <= 1'b1;
            client.rsp_status   <= bank.rsp_status;
            client.rsp_raw      <= bank.rsp_raw;
            client.rsp_voted    <= bank.rsp_voted;
            client.rsp_data     <= bank.rsp_data;
            client.rsp_single   <= bank.rsp_single;
            client.rsp_double   <= bank.rsp_double;
            client.rsp_syndrome <= bank.rsp_syndrome;
            client.rsp_code     <= bank.rsp_code;
            client.rsp_voted_hi <= '0;
            client.rsp_data_hi  <= '0;
            client.rsp_code_hi  <= '0;
            client.rsp_bits     <= bank.rsp_bits;
            client.rsp_s3       <= '0;
            // raw read of a BCH sector, no SECDED correction
            if (kind == READ_RAW) begin
              client.rsp_data     <= bank.rsp_voted[DATA_W-1:0];
              client.rsp_single   <= 1'b0;
              client.rsp_double   <= 1'b0;
              client.rsp_syndrome <= '0;
              client.rsp_code     <= bank.rsp_voted;
              client.rsp_bits     <= '0;
            end
          end
        endcase
      end
    end
  end

endmodule
