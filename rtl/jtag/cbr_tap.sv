// =============================================================================
// cbr_tap.sv : IEEE 1149.1 TAP controller and data registers
// =============================================================================

module cbr_tap
  import cbr_pkg::*;
#(
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT
) (
    input logic tck,
    input logic trst_n,
    input logic tck_rst_n,

    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    cbr_tdr_if.tap tdr
);

  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned DR_W = REG_ACCESS_W;

  // The TCK domain resets asynchronously on the synchronized trst_n, because
  // the TAP must reach Test-Logic-Reset and release tdo_en with tck stopped.

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  tap_state_e state_q;
  tap_state_e state_next;

  always_comb begin
    unique case (state_q)
      TAP_RESET:      state_next = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_next = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_next = TAP_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state_q <= TAP_RESET;
    end else begin
      state_q <= state_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Instruction register
  // ---------------------------------------------------------------------------
  logic [IR_W-1:0] ir_shift_q;
  logic [IR_W-1:0] ir_q;

  always_ff @(posedge tck) begin
    if (state_q == TAP_CAPTURE_IR) begin
      ir_shift_q <= IR_CAPTURE;
    end else if (state_q == TAP_SHIFT_IR) begin
      ir_shift_q <= {tdi, ir_shift_q[IR_W-1:1]};
    end
  end

  // update on the falling edge
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      ir_q <= IR_IDCODE;
    end else if (state_q == TAP_RESET) begin
      ir_q <= IR_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      ir_q <= ir_shift_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_ACCESS,
    DR_STATUS
  } dr_select_e;

  dr_select_e            select;
  logic       [DR_W-1:0] dr_shift_q;
  logic       [DR_W-1:0] dr_capture;
  logic       [DR_W-1:0] dr_shifted;

  always_comb begin
    unique case (ir_q)
      IR_IDCODE:     select = DR_IDCODE;
      IR_REG_ACCESS: select = DR_ACCESS;
      IR_STATUS:     select = DR_STATUS;
      default:       select = DR_BYPASS;
    endcase
  end

  always_comb begin
    unique case (select)
      DR_IDCODE: dr_capture = DR_W'(IDCODE_VALUE);
      DR_ACCESS: dr_capture = tdr.access_result;
      DR_STATUS: dr_capture = DR_W'(tdr.status_word);
      default:   dr_capture = '0;
    endcase
  end

  // tdi enters at the top bit of the selected length
  always_comb begin
    dr_shifted = dr_shift_q >> 1;
    unique case (select)
      DR_IDCODE: dr_shifted[IDCODE_W-1] = tdi;
      DR_ACCESS: dr_shifted[REG_ACCESS_W-1] = tdi;
      DR_STATUS: dr_shifted[JTAG_STATUS_W-1] = tdi;
      default:   dr_shifted[0] = tdi;
    endcase
  end

  always_ff @(posedge tck) begin
    if (state_q == TAP_CAPTURE_DR) begin
      dr_shift_q <= dr_capture;
    end else if (state_q == TAP_SHIFT_DR) begin
      dr_shift_q <= dr_shifted;
    end
  end

  assign tdr.access_update  = (state_q == TAP_UPDATE_DR) && (select == DR_ACCESS);
  assign tdr.access_request = dr_shift_q;

  // ---------------------------------------------------------------------------
  // Test data out, falling edge
  // ---------------------------------------------------------------------------
  // The output flops reset on the pin itself, so tdo_en falls with trst_n
  // whatever state the synchronizer holds. Their release needs no
  // synchronizer, because the controller is still held in Test-Logic-Reset
  // then and both flops load their reset value anyway.
  logic tdo_q;
  logic tdo_en_q;

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= (state_q == TAP_SHIFT_IR) || (state_q == TAP_SHIFT_DR);
      unique case (state_q)
        TAP_SHIFT_IR: tdo_q <= ir_shift_q[0];
        TAP_SHIFT_DR: tdo_q <= dr_shift_q[0];
        default:      tdo_q <= 1'b0;
      endcase
    end
  end

  assign tdo    = tdo_q;
  assign tdo_en = tdo_en_q;

endmodule
