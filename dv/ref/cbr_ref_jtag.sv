// =============================================================================
// cbr_ref_jtag.sv : reference model of the TAP and register bridge
// =============================================================================

package cbr_ref_jtag_pkg;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int unsigned IDCODE_DR_W = 32;
  localparam int unsigned REG_ACCESS_DR_W = 43;
  localparam int unsigned STATUS_DR_W = 32;
  localparam int unsigned BYPASS_DR_W = 1;
  localparam int unsigned STATUS_BOOT_BIT = 12;
  localparam logic [31:0] STATUS_REGISTER_MASK = 32'h0000_0FFF;
  localparam logic [9:0] POLL_WORD = 10'h3FF;

  // ---------------------------------------------------------------------------
  // TAP states of IEEE 1149.1
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'd0,
    RUN_TEST_IDLE    = 4'd1,
    SELECT_DR        = 4'd2,
    CAPTURE_DR       = 4'd3,
    SHIFT_DR         = 4'd4,
    EXIT1_DR         = 4'd5,
    PAUSE_DR         = 4'd6,
    EXIT2_DR         = 4'd7,
    UPDATE_DR        = 4'd8,
    SELECT_IR        = 4'd9,
    CAPTURE_IR       = 4'd10,
    SHIFT_IR         = 4'd11,
    EXIT1_IR         = 4'd12,
    PAUSE_IR         = 4'd13,
    EXIT2_IR         = 4'd14,
    UPDATE_IR        = 4'd15
  } tap_model_e;

  localparam int unsigned TAP_STATES = 16;

  function automatic tap_model_e next_state(input tap_model_e current, input bit mode);
    case (current)
      TEST_LOGIC_RESET: return mode ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return mode ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        return mode ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       return mode ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return mode ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return mode ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return mode ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return mode ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return mode ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        return mode ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return mode ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return mode ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return mode ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return mode ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return mode ? UPDATE_IR : SHIFT_IR;
      default:          return mode ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  // Outcome of one bridge request. data_known is clear where the register
  // holds state that only the design keeps (engine status, event bits), and
  // the test then compares against an APB read of the same register.
  typedef struct {
    bridge_status_e status;
    logic [31:0]    data;
    bit             data_known;
  } bridge_result_t;

  class cbr_ref_jtag;

    // -------------------------------------------------------------------------
    // Mirror of the register block
    // -------------------------------------------------------------------------
    logic                      [31:0] value        [REG_COUNT];
    bit                               known        [REG_COUNT];
    bit                               test_mode;
    bit                               test_lock;
    bit                               system_ready;
    bridge_result_t                   last_result;

    cbr_ref_pkg::cbr_ref_model        host;

    function new(input cbr_ref_pkg::cbr_ref_model host_model);
      host = host_model;
      system_reset();
      system_ready = 1'b0;
      tck_reset();
    endfunction

    // =========================================================================
    // Test access port
    // =========================================================================
    function logic [IR_W-1:0] ir_capture();
      return IR_CAPTURE;
    endfunction

    function logic [31:0] idcode();
      return IDCODE_DEFAULT;
    endfunction

    function bit is_bypass(input logic [IR_W-1:0] code);
      return !(code inside {IR_IDCODE, IR_REG_ACCESS, IR_STATUS});
    endfunction

    function int dr_length(input logic [IR_W-1:0] code);
      case (code)
        IR_IDCODE:     return IDCODE_DR_W;
        IR_REG_ACCESS: return REG_ACCESS_DR_W;
        IR_STATUS:     return STATUS_DR_W;
        default:       return BYPASS_DR_W;
      endcase
    endfunction

    // What tdo shows while length bits are shifted through BYPASS: the
    // captured 0 first, then tdi delayed by one cycle.
    function logic [63:0] bypass_out(input logic [63:0] shifted, input int length);
      logic [63:0] result;
      result = '0;
      for (int index = 1; index < length; index++) result[index] = shifted[index-1];
      return result;
    endfunction

    // STATUS data register from the register STATUS and the boot state
    function logic [31:0] status_word(input logic [31:0] register_status, input bit booting);
      logic [31:0] word;
      word                  = register_status & STATUS_REGISTER_MASK;
      word[STATUS_BOOT_BIT] = booting;
      return word;
    endfunction

    // =========================================================================
    // Resets
    // =========================================================================
    function void tck_reset();
      last_result.status     = BRIDGE_DONE;
      last_result.data       = '0;
      last_result.data_known = 1'b1;
    endfunction

    function void system_reset();
      test_mode    = 1'b0;
      test_lock    = 1'b0;
      system_ready = 1'b0;
      for (int index = 0; index < REG_COUNT; index++) begin
        value[index] = REG_RESET[index] & REG_RESET_MASK[index];
        known[index] = plain(index);
      end
    endfunction

    // Banks loaded: bridge requests are carried out from now on
    function void banks_ready();
      system_ready = 1'b1;
    endfunction

    // =========================================================================
    // Register map
    // =========================================================================
    function int index_of(input logic [11:0] addr);
      for (int index = 0; index < REG_COUNT; index++) begin
        if (REG_ADDR[index] == {addr[11:2], 2'b00}) return index;
      end
      return -1;
    endfunction

    // A register whose whole content follows from writes and its reset
    function bit plain(input int index);
      if (REG_ADDR[index] == ID_OFFSET) return 1'b1;
      if (REG_ADDR[index] == TEST_CTRL_OFFSET || REG_ADDR[index] == TEST_LOCK_OFFSET) return 1'b1;
      if (REG_READ_ONLY[index] || REG_W1C_MASK[index] != '0) return 1'b0;
      return REG_RW_MASK[index] != '0 && ((REG_RW_MASK[index] | REG_START_MASK[index])
                                          == REG_RESET_MASK[index]);
    endfunction

    function bit counter(input logic [11:0] addr);
      return addr inside {ECC_CORR_COUNT_OFFSET, ECC_UNCORR_COUNT_OFFSET};
    endfunction

    // Refusal by the rules of the map. start_refused is given by the test
    // where a command start meets a busy or not-ready engine.
    function bit refused(input bit write, input logic [11:0] addr, input logic [31:0] data,
                         input bit start_refused = 1'b0);
      int index;
      index = index_of(addr);
      if (index < 0) return 1'b1;
      if (REG_TEST_MODE[index] && !test_mode) return 1'b1;
      if (!write) return 1'b0;
      if (REG_READ_ONLY[index]) return 1'b1;
      if (REG_ADDR[index] == TEST_CTRL_OFFSET && data == TEST_KEY && test_lock) return 1'b1;
      if ((data & REG_START_MASK[index]) != '0 && start_refused) return 1'b1;
      return 1'b0;
    endfunction

    // Expected read data where the model knows it
    function bit predict_read(input logic [11:0] addr, output logic [31:0] data);
      int index;
      index = index_of(addr);
      data  = '0;
      if (index < 0) return 1'b0;
      case (addr)
        TEST_CTRL_OFFSET: data = 32'(test_mode);
        TEST_LOCK_OFFSET: data = 32'(test_lock);
        ECC_CORR_COUNT_OFFSET: data = 32'(host.corr_count > 32'hFFFF ? 32'hFFFF : host.corr_count);
        ECC_UNCORR_COUNT_OFFSET:
        data = 32'(host.uncorr_count > 32'hFFFF ? 32'hFFFF : host.uncorr_count);
        ECC_CORR_ADDR_OFFSET:
        data = 32'(host.corr_addr) | (32'(host.corr_bits) << ECC_CORR_ADDR_BITS_LSB);
        ECC_UNCORR_ADDR_OFFSET: data = 32'(host.uncorr_addr);
        ECC_UNCORR_SYND_OFFSET:
        data = 32'(host.uncorr_syndrome) | (32'(host.uncorr_s3) << ECC_UNCORR_SYND_S3_LSB);
        default: begin
          if (!known[index]) return 1'b0;
          data = value[index] & ~REG_START_MASK[index];
        end
      endcase
      return 1'b1;
    endfunction

    // Effect of an accepted write on the mirror and on the host model
    function void apply_write(input logic [11:0] addr, input logic [31:0] data);
      int index;
      index = index_of(addr);
      case (addr)
        TEST_CTRL_OFFSET: test_mode = data == TEST_KEY;
        TEST_LOCK_OFFSET: begin
          if (data[TEST_LOCK_LOCK_LSB]) begin
            test_lock = 1'b1;
            test_mode = 1'b0;
          end
        end
        ECC_CORR_COUNT_OFFSET: host.corr_count = 0;
        ECC_UNCORR_COUNT_OFFSET: host.uncorr_count = 0;
        default: value[index] = (value[index] & ~REG_RW_MASK[index]) | (data & REG_RW_MASK[index]);
      endcase
      case (addr)
        CFG_RD_WAIT_OFFSET: host.rd_wait = int'(value[index] & CFG_RD_WAIT_VALUE_MASK);
        CFG_NOMINAL_REF_OFFSET: host.nominal_ref = int'(value[index] & CFG_NOMINAL_REF_VALUE_MASK);
        CFG_PV_OFFSET_OFFSET: host.pv_offset = int'(value[index] & CFG_PV_OFFSET_VALUE_MASK);
        CFG_EV_OFFSET_OFFSET: host.ev_offset = int'(value[index] & CFG_EV_OFFSET_VALUE_MASK);
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Accesses
    // =========================================================================
    // One APB access: returns the expected PSLVERR and updates the mirror.
    function bit apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input bit start_refused = 1'b0);
      if (refused(write, addr, data, start_refused)) return 1'b1;
      if (write) apply_write(addr, data);
      return 1'b0;
    endfunction

    // A read of the last word only fetches the result and is never handed over
    function bit is_poll(input bit write, input logic [11:0] addr);
      return !write && addr[11:2] == POLL_WORD;
    endfunction

    // One bridge request carried through to its result. The result becomes
    // what the next capture returns.
    function bridge_result_t bridge_access(input bit write, input logic [11:0] addr,
                                           input logic [31:0] data, input bit start_refused = 1'b0);
      bridge_result_t result;
      if (is_poll(write, addr)) return last_result;
      result.data       = '0;
      result.data_known = 1'b1;
      if (!system_ready) begin
        result.status = BRIDGE_SYS_RESET;
      end else if (refused(write, addr, data, start_refused)) begin
        result.status = BRIDGE_REFUSED;
      end else if (write) begin
        result.status = BRIDGE_DONE;
        apply_write(addr, data);
      end else begin
        result.status     = BRIDGE_DONE;
        result.data_known = predict_read(addr, result.data);
      end
      last_result = result;
      return result;
    endfunction

  endclass

endpackage
