// =============================================================================
// cbr_bank_tb_pkg.sv : bank bench request and response types
// =============================================================================

package cbr_bank_tb_pkg;
  import cbr_pkg::*;

  typedef struct {
    maddr_t addr;
    ref_t   code;
    vote_e  votes;
    bit     pair;
  } request_t;

  typedef struct {
    bank_rsp_e status;
    bit        check_cells;
    codeword_t raw;
    codeword_t voted;
    bit        check_data;
    line_t     data;
    bit        single;
    bit        double_error;
    // pair reads (BCH mode), and raw lines that skip the correction
    bit        check_pair;
    bit        raw_line;
    codeword_t code;
    codeword_t voted_hi;
    codeword_t code_hi;
    line_t     data_hi;
    bit [1:0]  bits;
    bit [8:0]  s1;
    bit [8:0]  s3;
  } expect_t;

endpackage
