// =============================================================================
// cbr_record_store_props.sv : record commit and compaction rules for simulation
// =============================================================================

module cbr_record_store_props
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       pe_cmd_valid,
    input logic       pe_cmd_ready,
    input pe_op_e     pe_cmd_op,
    input maddr_t     pe_cmd_addr,
    input line_t      pe_cmd_data,
    input logic       pe_done,
    input pe_status_e pe_status,

    input logic               cam_sh_we,
    input logic [SPARE_W-1:0] cam_sh_spare,
    input logic               cam_sh_valid,
    input logic [LSECT_W-1:0] cam_sh_lsect,
    input logic               cam_swap,

    input logic         regs_cmd_valid,
    input logic         regs_cmd_ready,
    input spare_table_t regs_cmd_table,
    input logic         regs_cmd_store,
    input spare_table_t current_table,
    input logic         regs_done,
    input logic         regs_committed,
    input logic         repair_cmd_valid,
    input logic         repair_cmd_ready,
    input spare_table_t repair_cmd_table,
    input logic         repair_done,
    input logic         repair_committed,

    // boot choice and active sector
    input logic              choosing,
    input logic              chosen_valid,
    input logic              chosen_sector,
    input logic [SLOT_W-1:0] chosen_slot,
    input logic              active
);

  localparam int unsigned COPY_W = 2;
  localparam int unsigned TABLE_W = $bits(spare_table_t);
  localparam int unsigned CRC_W = 32;
  localparam logic [RECORD_COPIES-1:0] ALL_COPIES = '1;
  localparam int unsigned LOG_LINES = LOG_SLOTS * RECORD_COPIES;

  // ---------------------------------------------------------------------------
  // Record write in progress and copies ended OK
  // ---------------------------------------------------------------------------
  logic                             accept_regs;
  logic                             accept_repair;
  logic                             pe_accept;
  logic                             pe_record;
  logic         [       COPY_W-1:0] pe_copy;
  logic         [       SLOT_W-1:0] pe_slot;
  logic                             open_record_q;
  logic         [      PSECT_W-1:0] open_psect_q;
  logic         [      PSECT_W-1:0] ok_psect_q;

  logic                             write_q;
  spare_table_t                     table_q;
  logic         [       COPY_W-1:0] open_copy_q;
  logic         [       SLOT_W-1:0] open_slot_q;
  logic         [       SLOT_W-1:0] ok_slot_q;
  logic         [RECORD_COPIES-1:0] ok_copies_q;

  assign accept_regs   = regs_cmd_valid && regs_cmd_ready;
  assign accept_repair = repair_cmd_valid && repair_cmd_ready;
  assign pe_accept     = pe_cmd_valid && pe_cmd_ready;
  assign pe_record     = pe_cmd_op == PE_PROG && pe_cmd_addr.line < LINE_W'(LOG_LINES);
  assign pe_copy       = pe_cmd_addr.line[SLOT_W+:COPY_W];
  assign pe_slot       = pe_cmd_addr.line[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q       <= 1'b0;
      table_q       <= '0;
      open_copy_q   <= '0;
      open_slot_q   <= '0;
      open_record_q <= 1'b0;
      open_psect_q  <= '0;
      ok_slot_q     <= '0;
      ok_psect_q    <= '0;
      ok_copies_q   <= '0;
    end else begin
      if (accept_repair || accept_regs) begin
        write_q <= 1'b1;
        table_q     <= accept_repair ? repair_cmd_table :
                       regs_cmd_store ? current_table : regs_cmd_table;
        ok_copies_q <= '0;
      end else if (regs_done || repair_done) begin
        write_q <= 1'b0;
      end

      // copies of one slot of one sector; erases and trim lines end a run
      if (pe_accept) begin
        open_copy_q   <= pe_copy;
        open_slot_q   <= pe_slot;
        open_record_q <= pe_record;
        open_psect_q  <= pe_cmd_addr.psect;
        if (!pe_record || pe_copy == '0 || pe_slot != ok_slot_q ||
            pe_cmd_addr.psect != ok_psect_q) begin
          ok_copies_q <= '0;
          ok_slot_q   <= pe_slot;
          ok_psect_q  <= pe_cmd_addr.psect;
        end
      end
      if (pe_done) begin
        if (pe_status == PE_OK && open_record_q && open_slot_q == ok_slot_q &&
            open_psect_q == ok_psect_q) begin
          ok_copies_q[open_copy_q] <= 1'b1;
        end else begin
          ok_copies_q <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_shadow_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q && cam_sh_we |-> ok_copies_q == ALL_COPIES)
  else $error("shadow write before all record copies ended OK");

  p_swap_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q && cam_swap |-> ok_copies_q == ALL_COPIES)
  else $error("CAM swap before all record copies ended OK");

  p_committed_after_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q && ((regs_done && regs_committed) || (repair_done && repair_committed))
      |-> ok_copies_q == ALL_COPIES)
  else $error("record reported committed before all copies ended OK");

  p_program_holds_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q && pe_cmd_valid && pe_record |-> pe_cmd_data[CRC_W+:TABLE_W] == table_q)
  else $error("record copy does not hold the table of the command");

  p_shadow_holds_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q && cam_sh_we |-> cam_sh_valid == spare_in_use(table_q[cam_sh_spare].state)
      && (!cam_sh_valid || cam_sh_lsect == table_q[cam_sh_spare].lsect))
  else $error("shadow entry differs from the committed table");

  // ---------------------------------------------------------------------------
  // Latest committed record kept
  // ---------------------------------------------------------------------------
  // The boot's chosen record is the latest one until three copies of another
  // slot end OK.
  logic              pe_sector;
  logic              third_ok;
  logic              started_q;
  logic              keep_valid_q;
  logic              keep_sector_q;
  logic [SLOT_W-1:0] keep_slot_q;

  assign pe_sector = pe_cmd_addr.psect[0];
  assign third_ok = pe_done && pe_status == PE_OK && open_record_q && open_copy_q == COPY_W'(2) &&
                    ok_copies_q == 3'b011 && open_slot_q == ok_slot_q &&
                    open_psect_q == ok_psect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      keep_valid_q  <= 1'b0;
      keep_sector_q <= 1'b0;
      keep_slot_q   <= '0;
    end else if (choosing) begin
      started_q     <= 1'b1;
      keep_valid_q  <= chosen_valid;
      keep_sector_q <= chosen_sector;
      keep_slot_q   <= chosen_slot;
    end else if (third_ok) begin
      keep_valid_q  <= 1'b1;
      keep_sector_q <= ok_psect_q[0];
      keep_slot_q   <= ok_slot_q;
    end
  end

  p_keep_not_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && keep_valid_q && pe_accept && pe_cmd_op == PE_ERASE |-> pe_sector != keep_sector_q)
  else $error("erase of the sector that holds the latest committed record");

  p_keep_not_programmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && keep_valid_q && pe_accept && pe_record && pe_sector == keep_sector_q
      |-> pe_slot != keep_slot_q)
  else $error("program over the latest committed record");

  p_erase_other_sector :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && pe_cmd_op == PE_ERASE |-> pe_sector != active)
  else $error("erase of the active sector");

  c_swap_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_q && cam_swap);

endmodule

bind cbr_record_store cbr_record_store_props u_record_store_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .pe_cmd_valid    (pe.cmd_valid),
    .pe_cmd_ready    (pe.cmd_ready),
    .pe_cmd_op       (pe.cmd_op),
    .pe_cmd_addr     (pe.cmd_addr),
    .pe_cmd_data     (pe.cmd_data),
    .pe_done         (pe.done),
    .pe_status       (pe.status),
    .cam_sh_we       (cam.sh_we),
    .cam_sh_spare    (cam.sh_spare),
    .cam_sh_valid    (cam.sh_valid),
    .cam_sh_lsect    (cam.sh_lsect),
    .cam_swap        (cam.swap),
    .regs_cmd_valid  (rec_regs.cmd_valid),
    .regs_cmd_ready  (rec_regs.cmd_ready),
    .regs_cmd_table  (rec_regs.cmd_table),
    .regs_cmd_store  (rec_regs.cmd_store),
    .current_table   (rec_regs.table_),
    .regs_done       (rec_regs.done),
    .regs_committed  (rec_regs.committed),
    .repair_cmd_valid(rec_repair.cmd_valid),
    .repair_cmd_ready(rec_repair.cmd_ready),
    .repair_cmd_table(rec_repair.cmd_table),
    .repair_done     (rec_repair.done),
    .repair_committed(rec_repair.committed),
    .choosing        (state_q == ST_CHOOSE),
    .chosen_valid    (chosen_valid),
    .chosen_sector   (pick),
    .chosen_slot     (best_slot_q[pick]),
    .active          (active_q)
);
