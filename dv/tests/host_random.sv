// =============================================================================
// host_random.sv : seeded random host traffic against the model
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam int GROUPS = 300;

  int          sectors        [4] = '{0, 1, 100, 255};

  // expected result of every data beat of the plan, in bus order
  logic [31:0] expected_data  [$];
  logic        expected_resp  [$];
  int          expected_cycles[$];
  bit          check_cycles;

  function automatic logic [31:0] random_addr();
    return {
      10'($urandom),
      1'($urandom),
      8'(sectors[$urandom_range(3)]),
      9'($urandom_range(7)),
      2'($urandom),
      2'($urandom)
    };
  endfunction

  function automatic void expect_read(input logic [31:0] addr);
    cbr_ref_pkg::host_result_t result;
    result = cbr_tb.ref_model.host_read(addr);
    expected_data.push_back(result.data);
    expected_resp.push_back(result.resp);
    expected_cycles.push_back(result.latency);
  endfunction

  function automatic void add_segment();
    logic [31:0] addr;
    logic [ 2:0] burst;
    int          kind;
    addr = random_addr();
    kind = $urandom_range(9);
    case (kind)
      0, 1, 2: begin
        cbr_tb.u_ahb.add_item(addr, TRANS_NONSEQ, 3'($urandom_range(2)));
        expect_read(addr);
      end
      3, 4: begin
        int incr_beats;
        burst = 3'($urandom_range(5, 1));
        if (burst == 3'd4) burst = 3'd2;
        incr_beats = $urandom_range(5, 2);
        addr[1:0]  = 2'b00;
        cbr_tb.u_ahb.add_burst(addr, burst, 3'd2, incr_beats, $urandom_range(2) == 0 ? 0 : -1,
                               $urandom_range(2));
        for (int beat = 0; beat < cbr_tb.u_ahb.burst_beats(burst, incr_beats); beat++) begin
          expect_read(cbr_tb.u_ahb.beat_address(addr, burst, 3'd2, beat));
        end
      end
      5: begin
        cbr_tb.u_ahb.add_item(addr, TRANS_NONSEQ, 3'd2, 3'd0, 1'b1, $urandom);
        expected_data.push_back('x);
        expected_resp.push_back(1'b1);
        expected_cycles.push_back(2);
      end
      6, 7: begin
        repeat ($urandom_range(3, 1)) cbr_tb.u_ahb.add_item(addr, TRANS_IDLE);
      end
      default: begin
        cbr_tb.u_ahb.add_item(addr, TRANS_NONSEQ, 3'd2, 3'd0, 1'b0, '0, 1'b0, $urandom_range(4));
      end
    endcase
  endfunction

  task automatic plan_group();
    expected_data.delete();
    expected_resp.delete();
    expected_cycles.delete();
    cbr_tb.u_ahb.clear_plan();
    repeat ($urandom_range(4, 1)) add_segment();
  endtask

  task automatic check_group(input int group);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp.size(), expected_resp.size(), $sformatf(
                    "group %0d beat count", group));
    foreach (expected_resp[beat]) begin
      if (beat >= cbr_tb.u_ahb.rd_resp.size()) break;
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[beat], expected_resp[beat], $sformatf(
                      "group %0d beat %0d resp @%h", group, beat, cbr_tb.u_ahb.rd_addr[beat]));
      if (expected_resp[beat] === 1'b0) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], expected_data[beat], $sformatf(
                        "group %0d beat %0d data @%h", group, beat, cbr_tb.u_ahb.rd_addr[beat]));
      end else begin
        cbr_tb.check(cbr_tb.u_ahb.rd_error_ok[beat], $sformatf(
                     "group %0d beat %0d two-cycle ERROR", group, beat));
      end
      if (check_cycles) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[beat], expected_cycles[beat], $sformatf(
                        "group %0d beat %0d cycles @%h", group, beat, cbr_tb.u_ahb.rd_addr[beat]));
      end
    end
    foreach (cbr_tb.u_ahb.item_cycles[item]) begin
      cbr_tb.check(cbr_tb.u_ahb.item_cycles[item] >= 1, $sformatf(
                   "group %0d item %0d finished", group, item));
    end
  endtask

  initial begin
    cbr_tb.begin_test("host_random");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, 0, 32'h9000 + bank);
      cbr_tb.preload_sector_random(bank, 100, 32'h9100 + bank);
    end

    // a few uncorrectable lines among the weak-tail single errors
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.u_flash.force_threshold(bank, 100, 3, 10, 60.0);
      cbr_tb.u_flash.force_threshold(bank, 100, 3, 90, 60.0);
      cbr_tb.u_flash.force_threshold(bank, 1, 5, 7, 200.0);
      cbr_tb.u_flash.force_threshold(bank, 1, 5, 129, 200.0);
      cbr_tb.u_flash.force_threshold(bank, 255, 2, 44, 200.0);
    end

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    check_cycles = 1'b1;

    for (int group = 0; group < GROUPS; group++) begin
      plan_group();

      // Now and then a reset cuts a group. Its beats are not checked, and the
      // next group starts in the first cycle after the reset.
      if (group % 100 == 99) begin
        fork
          cbr_tb.u_ahb.execute();
          begin
            cbr_tb.wait_cycles($urandom_range(20, 1));
            cbr_tb.reset_dut($urandom_range(4, 1));
          end
        join
        check_cycles = 1'b0;
        continue;
      end

      cbr_tb.u_ahb.execute();
      check_group(group);
      if (!check_cycles) begin
        cbr_tb.wait_bank_ready();
        cbr_tb.wait_banks_idle();
        check_cycles = 1'b1;
      end
    end

    cbr_tb.check_ecc_log("random");
    cbr_tb.finish();
  end

endmodule
