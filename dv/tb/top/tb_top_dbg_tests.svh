  // DEBUG PLANE MODELS
  amu_jtag_driver debugger = new(jtag);
  amu_axi_master spy_master = new(spy);
  int dbg_errors_seen = 0;

  // A bridge write reaches amu_cfg a few core cycles after its Update-DR.
  // The model takes it at this estimate; tests keep host reads of a register
  // away from a bridge write to it until that write has ended.
  localparam integer JTAG_ACCEPT_GUESS = 4;

  typedef struct {
    longint at;
    bit [15:0] address;
    bit [31:0] data;
    bit [1:0] resp;
    bit applied;
  } jtag_write_t;
  jtag_write_t jtag_writes[$];
  bit [1:0] jtag_write_resp[$];

  // model states over the interval in which a bridge read can be sampled
  bit jtag_read_open = 0;
  bit [15:0] jtag_read_address;
  bit [1:0] jtag_read_resp;
  bit [31:0] jtag_seen_data[$];
  bit [31:0] jtag_seen_care[$];

  bit [DBG_IR_W-1:0] jtag_instruction = DBG_IR_IDCODE;
  int jtag_accesses = 0;
  int jtag_busy_retries = 0;

  // Once per core cycle, after the host monitor
  function automatic void dbg_cycle(longint c);
    bit [31:0] expected;
    bit [31:0] care;
    spy_master.step();
    if (dbg_error_count != dbg_errors_seen) begin
      errors += dbg_error_count - dbg_errors_seen;
      dbg_errors_seen = dbg_error_count;
    end
    if (!rst_n) begin
      // a bridge write not yet taken is never performed after a core reset
      jtag_writes.delete();
      spy_reset();
      return;
    end
    xtrig_cycle(c);
    while (jtag_writes.size() > 0 && jtag_writes[0].at <= c) begin
      jtag_write_t write = jtag_writes.pop_front();
      jtag_write_resp.push_back(model.host_write(c, write.address, write.data, 4'hF));
    end
    if (jtag_read_open) begin
      jtag_read_resp = model.host_read(jtag_read_address, expected, care);
      jtag_seen_data.push_back(expected);
      jtag_seen_care.push_back(care);
    end
  endfunction

  // TAP ACCESS

  // With at_once the scan starts at the next TCK edge, without the random pause
  task automatic jtag_select(bit [DBG_IR_W-1:0] instruction, input bit at_once = 0);
    jtag_bits_t captured;
    if (jtag_instruction == instruction) return;
    if (at_once) debugger.scan(1'b1, jtag_bits_t'(instruction), DBG_IR_W, captured);
    else debugger.scan_ir(jtag_bits_t'(instruction), DBG_IR_W, captured);
    if (captured[DBG_IR_W-1:0] !== DBG_IR_CAPTURE)
      fail($sformatf("IR captured 0x%0h, expected 0x%0h", captured[DBG_IR_W-1:0], DBG_IR_CAPTURE));
    else cover_tap(instruction);
    jtag_instruction = instruction;
  endtask

  // One DBG_ACCESS pass. Its captured fields are those of the access before.
  task automatic jtag_pass(bit [DBG_OP_W-1:0] op, bit [15:0] address, bit [31:0] data,
                           output bit [DBG_STATUS_W-1:0] status,
                           output bit [15:0] last_address, output bit [31:0] last_data);
    jtag_bits_t value = '0;
    jtag_bits_t captured;
    jtag_select(DBG_IR_ACCESS);
    value[DBG_OP_LSB+:DBG_OP_W] = op;
    value[DBG_ADDR_LSB+:DBG_ADDR_W] = address;
    value[DBG_DATA_LSB+:DBG_DATA_W] = data;
    debugger.scan_dr(value, DBG_ACCESS_W, captured);
    status = captured[DBG_STATUS_LSB+:DBG_STATUS_W];
    last_address = captured[DBG_ADDR_LSB+:DBG_ADDR_W];
    last_data = captured[DBG_DATA_LSB+:DBG_DATA_W];
    if (captured[DBG_OP_LSB+:DBG_OP_W] !== '0) fail("DBG_ACCESS captured a nonzero operation");
  endtask

  // Issues one access, repeating the pass while the bridge is busy
  task automatic jtag_issue(bit write, bit [15:0] address, bit [31:0] data);
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] last_address;
    bit [31:0] last_data;
    int tries = 0;
    do begin
      jtag_pass(write ? DBG_OP_WRITE : DBG_OP_READ, address, data, status, last_address,
                last_data);
      tries++;
      if (status == DBG_ST_BUSY) jtag_busy_retries++;
    end while (status == DBG_ST_BUSY && tries < 200);
    if (status == DBG_ST_BUSY) fail("bridge busy for 200 passes");
    cover_bridge(1);
    jtag_accesses++;
  endtask

  // Polls with empty passes until the access has ended
  task automatic jtag_wait(bit [15:0] address, output bit [DBG_STATUS_W-1:0] status,
                           output bit [31:0] data, input int max_passes = 400);
    bit [15:0] last_address;
    int passes = 0;
    do begin
      jtag_pass('0, '0, '0, status, last_address, data);
      passes++;
    end while (status == DBG_ST_BUSY && passes < max_passes);
    cover_bridge(0);
    if (status == DBG_ST_BUSY) fail($sformatf("bridge access to 0x%04h busy for %0d passes", address, max_passes));
    if (last_address !== address)
      fail($sformatf("bridge reports address 0x%04h, expected 0x%04h", last_address, address));
  endtask

  function automatic bit [1:0] jtag_expected_status(bit [1:0] resp);
    return (resp == RESP_OKAY) ? DBG_ST_DONE : DBG_ST_FAILED;
  endfunction

  // Write through the bridge. With to_model set the model takes it at the
  // estimated acceptance cycle and its response is checked.
  task automatic jtag_write(bit [15:0] address, bit [31:0] data,
                            output bit [DBG_STATUS_W-1:0] status, input bit to_model = 1);
    jtag_write_t write;
    bit [31:0] ignored;
    jtag_issue(1, address, data);
    if (to_model) begin
      write.at = cycle + JTAG_ACCEPT_GUESS;
      write.address = address;
      write.data = data;
      jtag_writes.push_back(write);
    end
    jtag_wait(address, status, ignored);
    if (status == DBG_ST_DONE) cover_host_write(address, data);
    if (to_model && rst_n && cycle > reset_release) begin
      if (jtag_write_resp.size() == 0) fail("bridge write ended before the model took it");
      else begin
        bit [1:0] resp = jtag_write_resp.pop_front();
        if (status != jtag_expected_status(resp))
          fail($sformatf("bridge write 0x%04h status %0d, expected %0d", address, status,
                         jtag_expected_status(resp)));
      end
    end
  endtask

  // Read through the bridge, checked against every model state from the
  // issuing pass to the pass that reports it
  task automatic jtag_read(bit [15:0] address, output bit [31:0] data,
                           output bit [DBG_STATUS_W-1:0] status, input bit check = 1);
    bit matched = 0;
    longint issued = cycle;
    jtag_read_address = address;
    jtag_seen_data.delete();
    jtag_seen_care.delete();
    jtag_read_open = 1;
    jtag_issue(0, address, 0);
    jtag_wait(address, status, data);
    jtag_read_open = 0;
    model.ecc_bus_read(address, issued, cycle);
    if (!check) return;
    if (status != jtag_expected_status(jtag_read_resp)) begin
      fail($sformatf("bridge read 0x%04h status %0d, expected %0d", address, status,
                     jtag_expected_status(jtag_read_resp)));
      return;
    end
    if (status != DBG_ST_DONE) begin
      if (data !== '0) fail("bridge read data not zero after a failed read");
      return;
    end
    foreach (jtag_seen_data[i])
      if (((data ^ jtag_seen_data[i]) & jtag_seen_care[i]) == 0) matched = 1;
    if (!matched)
      fail($sformatf("bridge read 0x%04h gave 0x%08h, model 0x%08h", address, data,
                     jtag_seen_data.size() > 0 ? jtag_seen_data[0] : 32'h0));
    cover_host_read(address, data, RESP_OKAY);
  endtask

  task automatic jtag_read_reg(string name, output bit [31:0] data, input int index = 0,
                               input int sub = 0);
    bit [DBG_STATUS_W-1:0] status;
    jtag_read(reg_address(name, index, sub), data, status);
  endtask

  task automatic jtag_write_reg(string name, bit [31:0] data, input int index = 0,
                                input int sub = 0);
    bit [DBG_STATUS_W-1:0] status;
    jtag_write(reg_address(name, index, sub), data, status);
  endtask

  task automatic dbg_finish(int min_frames);
    if (dbg_error_count != dbg_errors_seen) begin
      errors += dbg_error_count - dbg_errors_seen;
      dbg_errors_seen = dbg_error_count;
    end
    finish_test(min_frames);
  endtask

  int spy_entries_checked = 0;

  final
    if (jtag_accesses > 0 || spy_entries_checked > 0)
      $display("debug plane: %0d bridge accesses, %0d busy passes, %0d spy entries checked",
               jtag_accesses, jtag_busy_retries, spy_entries_checked);

`include "tb_top_dbg_access.svh"
`include "tb_top_dbg_xtrig.svh"

  task automatic run_dbg_test(string name);
    case (name)
      "jtag_tap": test_jtag_tap();
      "jtag_csr": test_jtag_csr();
      "jtag_commit": test_jtag_commit();
      "jtag_host_mix": test_jtag_host_mix();
      "jtag_core_reset": test_jtag_core_reset();
      "jtag_stopped_reset": test_jtag_stopped_reset();
      "jtag_answer_reset": test_jtag_answer_reset();
      "jtag_tck_reset": test_jtag_tck_reset();
      "jtag_disable": test_jtag_disable();
      "spy_link_error": test_spy_link_error();
      "spy_commit": test_spy_commit();
      "spy_freeze_between": test_spy_freeze_between();
      "spy_slverr": test_spy_slverr();
      "spy_reset": test_spy_reset();
      "xtrig_wire_or": test_xtrig_wire_or();
      "xtrig_p2p": test_xtrig_p2p();
      "xtrig_irq": test_xtrig_irq();
      "xtrig_lanes": test_xtrig_lanes();
      "reconfig_dbg": test_reconfig_dbg();
      default: begin
        $display("ERROR: unknown test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask
