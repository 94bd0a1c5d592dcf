// =============================================================================
// cbr_tap_chk.sv : TAP controller assertions and bind
// =============================================================================

module cbr_tap_chk
  import cbr_pkg::*;
(
    input logic                  tck,
    input logic                  tck_rst_n,
    input logic                  tms,
    input logic                  tdo,
    input logic                  tdo_en,
    input tap_state_e            state_q,
    input logic       [IR_W-1:0] ir_q,
    input logic                  access_update
);

  // ---------------------------------------------------------------------------
  // Transition table
  // ---------------------------------------------------------------------------
  function automatic tap_state_e next_state(input tap_state_e state, input logic mode);
    unique case (state)
      TAP_RESET:      return mode ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  return mode ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return mode ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return mode ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return mode ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  return mode ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return mode ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return mode ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return mode ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return mode ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow of the last edge
  // ---------------------------------------------------------------------------
  tap_state_e       expected_q;
  logic             valid_q;
  logic       [2:0] high_count_q;

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      expected_q   <= TAP_IDLE;
      valid_q      <= 1'b0;
      high_count_q <= '0;
    end else begin
      expected_q <= next_state(state_q, tms);
      valid_q    <= 1'b1;
      if (!tms) begin
        high_count_q <= '0;
      end else if (high_count_q != 3'd5) begin
        high_count_q <= high_count_q + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_legal_transition :
  assert property (@(posedge tck) disable iff (!tck_rst_n) valid_q |-> state_q == expected_q);

  a_five_high_reset :
  assert property (@(posedge tck) disable iff (!tck_rst_n) high_count_q == 3'd5 |-> state_q == TAP_RESET);

  // tdo_en was set at the falling edge within the state now sampled
  a_enable_in_shift :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      tdo_en == (state_q == TAP_SHIFT_DR || state_q == TAP_SHIFT_IR));

  a_tdo_low_when_off :
  assert property (@(posedge tck) !tdo_en |-> !tdo);

  a_idcode_in_reset :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      state_q == TAP_RESET && valid_q |-> ir_q == IR_IDCODE);

  a_update_only_in_update_dr :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      access_update |-> state_q == TAP_UPDATE_DR && ir_q == IR_REG_ACCESS);

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_pause_dr :
  cover property (@(posedge tck) disable iff (!tck_rst_n) state_q == TAP_PAUSE_DR);
  c_pause_ir :
  cover property (@(posedge tck) disable iff (!tck_rst_n) state_q == TAP_PAUSE_IR);
  c_update_access :
  cover property (@(posedge tck) disable iff (!tck_rst_n) access_update);

endmodule

bind cbr_tap cbr_tap_chk u_tap_chk (
    .tck          (tck),
    .tck_rst_n    (tck_rst_n),
    .tms          (tms),
    .tdo          (tdo),
    .tdo_en       (tdo_en),
    .state_q      (state_q),
    .ir_q         (ir_q),
    .access_update(tdr.access_update)
);
