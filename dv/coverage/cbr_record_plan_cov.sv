// =============================================================================
// cbr_record_plan_cov.sv : test plan cover points of the record store
// =============================================================================

module cbr_record_plan_cov (
    input logic clk,
    input logic rst_n,

    input logic booting,
    input logic checked,
    input logic accepted,
    input logic boot_rewrite,
    input logic log_full,
    input logic swap
);

  logic boot_rewrite_q;

  always_ff @(posedge clk) boot_rewrite_q <= boot_rewrite;

  c_record_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) booting && checked && accepted);
  c_record_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) booting && checked && !accepted);
  c_boot_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) boot_rewrite && !boot_rewrite_q);
  c_full_on_write :
  cover property (@(posedge clk) disable iff (!rst_n) !booting && log_full);
  c_full_on_boot :
  cover property (@(posedge clk) disable iff (!rst_n) booting && log_full);
  c_swap_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) !booting && swap);

endmodule

bind cbr_record_store cbr_record_plan_cov u_record_plan_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .booting     (boot_q),
    .checked     (u_log_scan.check_valid_q && crc_out_valid),
    .accepted    (u_log_scan.accept),
    .boot_rewrite(boot_rewrite_q),
    .log_full    (state_q == ST_WRITE_START && write_slot_q == (SLOT_W + 1)'(SLOTS)),
    .swap        (cam.swap)
);
