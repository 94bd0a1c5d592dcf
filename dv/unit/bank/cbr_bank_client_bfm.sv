// =============================================================================
// cbr_bank_client_bfm.sv : bank client driver and response checker
// =============================================================================

module cbr_bank_client_bfm
  import cbr_pkg::*;
  import cbr_bank_tb_pkg::*;
#(
    parameter string NAME = "client"
) (
    input logic clk,
    input logic rst_n,

    cbr_bank_if.client port
);

  request_t        requests       [$];
  expect_t         expects        [$];
  longint unsigned response_cycles[$];
  longint unsigned cycle = 0;
  int unsigned     accepted = 0;
  int unsigned     responses = 0;
  int unsigned     errors = 0;

  initial begin
    port.req_valid = 1'b0;
    port.req_op    = OP_READ;
    port.req_addr  = '0;
    port.req_ref   = '0;
    port.req_votes = VOTE_1;
    port.req_mask  = '0;
    port.req_pair  = 1'b0;
  end

  task automatic send(input maddr_t addr, input ref_t code, input vote_e votes, input expect_t exp);
    requests.push_back('{addr: addr, code: code, votes: votes, pair: 1'b0});
    expects.push_back(exp);
  endtask

  task automatic send_pair(input maddr_t addr, input ref_t code, input vote_e votes,
                           input expect_t exp);
    requests.push_back('{addr: addr, code: code, votes: votes, pair: 1'b1});
    expects.push_back(exp);
  endtask

  function automatic void flush();
    requests.delete();
    expects.delete();
  endfunction

  function automatic bit idle();
    return (requests.size() == 0) && (expects.size() == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Drive and check, sampled at the edge and driven after it
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      port.req_valid <= 1'b0;
    end else begin
      if (port.req_valid && port.req_ready) begin
        accepted++;
        void'(requests.pop_front());
      end

      if (port.rsp_valid) begin
        responses++;
        response_cycles.push_back(cycle);
        if (expects.size() == 0) begin
          $error("%s: response without a request", NAME);
          errors++;
        end else begin
          expect_t exp;
          exp = expects.pop_front();
          if (port.rsp_status != exp.status) begin
            $error("%s: status %s, expected %s", NAME, port.rsp_status.name(), exp.status.name());
            errors++;
          end else if (exp.status == RSP_OK) begin
            if (exp.check_cells && (port.rsp_raw !== exp.raw || port.rsp_voted !== exp.voted)) begin
              $error("%s: raw or voted cells differ from the model", NAME);
              errors++;
            end
            if (exp.check_data && (port.rsp_single !== exp.single ||
                                   port.rsp_double !== exp.double_error)) begin
              $error("%s: flags single %b double %b, expected %b %b", NAME, port.rsp_single,
                     port.rsp_double, exp.single, exp.double_error);
              errors++;
            end
            if (exp.check_data && !exp.double_error && port.rsp_data !== exp.data) begin
              $error("%s: corrected data differs from the model", NAME);
              errors++;
            end
            if (exp.raw_line && (port.rsp_data !== exp.voted[DATA_W-1:0] ||
                                 port.rsp_syndrome !== '0 || port.rsp_single !== 1'b0 ||
                                 port.rsp_double !== 1'b0)) begin
              $error("%s: raw line data %h syndrome %h flags %b%b, expected the voted bits", NAME,
                     port.rsp_data, port.rsp_syndrome, port.rsp_single, port.rsp_double);
              errors++;
            end
            if (exp.check_pair && (port.rsp_code !== exp.code || port.rsp_code_hi !== exp.code_hi ||
                                   port.rsp_voted !== exp.voted ||
                                   port.rsp_voted_hi !== exp.voted_hi ||
                                   port.rsp_data !== exp.data || port.rsp_data_hi !== exp.data_hi)) begin
              $error("%s: pair codewords differ from the reference decode", NAME);
              errors++;
            end
            if (exp.check_pair && (port.rsp_bits !== exp.bits || port.rsp_syndrome !== exp.s1 ||
                                   port.rsp_s3 !== exp.s3 ||
                                   port.rsp_single !== (exp.bits != 0) ||
                                   port.rsp_double !== exp.double_error)) begin
              $error(
                  "%s: pair outcome bits %0d S1 %h S3 %h single %b double %b, expected %0d %h %h %b",
                  NAME, port.rsp_bits, port.rsp_syndrome, port.rsp_s3, port.rsp_single,
                  port.rsp_double, exp.bits, exp.s1, exp.s3, exp.double_error);
              errors++;
            end
          end
        end
      end

      port.req_valid <= (requests.size() != 0);
      if (requests.size() != 0) begin
        port.req_op    <= OP_READ;
        port.req_addr  <= requests[0].addr;
        port.req_ref   <= requests[0].code;
        port.req_votes <= requests[0].votes;
        port.req_mask  <= '0;
        port.req_pair  <= requests[0].pair;
      end
    end
  end

endmodule
