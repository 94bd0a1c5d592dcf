// =============================================================================
// cbr_bank_tb_pkg.sv : bank bench request and response types
// =============================================================================

package cbr_bank_tb_pkg;
  import cbr_pkg::*;

  typedef struct {
    maddr_t addr;
    ref_t   code;
    vote_e  votes;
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
  } expect_t;

endpackage
