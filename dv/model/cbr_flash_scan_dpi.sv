// =============================================================================
// cbr_flash_scan_dpi.sv : macro model fail counts for the margin scan
// =============================================================================

package cbr_flash_scan_dpi_pkg;

  import "DPI-C" function void fm_scan_expect(
    input int line,
    input bit [136:0] codeword
  );
  import "DPI-C" function void fm_scan_profile(
    input int bank,
    input int psect
  );
  import "DPI-C" function int fm_scan_fail_program(input int code);
  import "DPI-C" function int fm_scan_fail_erase(input int code);

endpackage
