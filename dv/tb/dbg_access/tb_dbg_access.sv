`timescale 1ns / 1ps

module tb_dbg_access;

  import amu_regs_pkg::*;
  import amu_dbg_tb_pkg::*;

  `include "amu_defs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [2:0] OUTCOME_NONE = 3'd0;
  localparam [2:0] OUTCOME_SWITCHED = 3'd3;
  localparam integer COMMIT_CYCLES = 300;   // COMMIT write to SWITCHED in the window model
  localparam integer MAX_PRINTED = 30;

  // CLOCK, RESETS AND CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic jtag_trst_n = 1'b1;
  logic dbg_disable = 1'b0;
  longint cycle = 0;
  longint reset_release = 0;
  longint watchdog_cycles = 400000;
  int errors = 0;
  int printed = 0;
  bit first_error = 0;
  bit random_start = 0;
  string test_name;
  always #2 clk = ~clk;

  // HOST PORT
  logic axil_awvalid = 0;
  wire axil_awready;
  logic [15:0] axil_awaddr = 0;
  logic axil_wvalid = 0;
  wire axil_wready;
  logic [31:0] axil_wdata = 0;
  logic [3:0] axil_wstrb = 0;
  wire axil_bvalid;
  logic axil_bready = 0;
  wire [1:0] axil_bresp;
  logic axil_arvalid = 0;
  wire axil_arready;
  logic [15:0] axil_araddr = 0;
  wire axil_rvalid;
  logic axil_rready = 0;
  wire [31:0] axil_rdata;
  wire [1:0] axil_rresp;

  // CONFIGURATION PORT
  wire cfg_awvalid;
  logic cfg_awready = 0;
  wire [15:0] cfg_awaddr;
  wire [2:0] cfg_awprot;
  wire cfg_wvalid;
  logic cfg_wready = 0;
  wire [31:0] cfg_wdata;
  wire [3:0] cfg_wstrb;
  logic cfg_bvalid = 0;
  wire cfg_bready;
  logic [1:0] cfg_bresp = 0;
  wire cfg_arvalid;
  logic cfg_arready = 0;
  wire [15:0] cfg_araddr;
  wire [2:0] cfg_arprot;
  logic cfg_rvalid = 0;
  wire cfg_rready;
  logic [31:0] cfg_rdata = 0;
  logic [1:0] cfg_rresp = 0;

  amu_jtag_if jtag ();

  // The core reset reaches the unit as amu_top gives it, released
  // synchronously, because the checkers assume a reset at least two cycles long.
  wire core_rst_n;

  amu_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(core_rst_n)
  );

  amu_dbg_access dut (
      .clk_i           (clk),
      .rst_ni          (core_rst_n),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i (axil_awaddr),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (axil_wvalid),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (axil_wstrb),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (axil_bready),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i (axil_araddr),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (axil_rready),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .m_axil_awvalid_o(cfg_awvalid),
      .m_axil_awready_i(cfg_awready),
      .m_axil_awaddr_o (cfg_awaddr),
      .m_axil_awprot_o (cfg_awprot),
      .m_axil_wvalid_o (cfg_wvalid),
      .m_axil_wready_i (cfg_wready),
      .m_axil_wdata_o  (cfg_wdata),
      .m_axil_wstrb_o  (cfg_wstrb),
      .m_axil_bvalid_i (cfg_bvalid),
      .m_axil_bready_o (cfg_bready),
      .m_axil_bresp_i  (cfg_bresp),
      .m_axil_arvalid_o(cfg_arvalid),
      .m_axil_arready_i(cfg_arready),
      .m_axil_araddr_o (cfg_araddr),
      .m_axil_arprot_o (cfg_arprot),
      .m_axil_rvalid_i (cfg_rvalid),
      .m_axil_rready_o (cfg_rready),
      .m_axil_rdata_i  (cfg_rdata),
      .m_axil_rresp_i  (cfg_rresp),
      .jtag_tck_i      (jtag.tck),
      .jtag_trst_ni    (jtag_trst_n && jtag.trst_n),
      .jtag_tms_i      (jtag.tms),
      .jtag_tdi_i      (jtag.tdi),
      .jtag_tdo_o      (jtag.tdo),
      .jtag_tdo_oe_o   (jtag.tdo_oe),
      .dbg_disable_i   (dbg_disable)
  );

  function automatic void fail(string message);
    errors++;
    printed++;
    if (printed <= MAX_PRINTED) $display("ERROR: cycle %0d: %s", cycle, message);
    if (printed == MAX_PRINTED) $display("ERROR: further errors are counted only");
    if (first_error) $fatal(1, "stopped at the first error");
  endfunction

  function automatic void expect_value(string what, bit [63:0] seen, bit [63:0] expected);
    if (seen !== expected) fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic bit [15:0] reg_address(string name, int index = 0, int sub = 0);
    int unsigned offset = amu_regs_offset(name, index, sub);
    if (offset == 32'hFFFF_FFFF) fail($sformatf("register %s not in the header", name));
    return offset[15:0];
  endfunction

  // REGISTER WINDOW MODEL
  // The CSR window as the host sees it: which offsets answer OKAY, and the
  // words they hold. Every word is cleared by the core reset, as in amu_cfg.
  bit [31:0] window[bit [15:0]];
  longint commit_due = -1;
  bit [2:0] commit_outcome = OUTCOME_NONE;

  function automatic bit is_shadow(bit [15:0] address);
    return address[15:14] == 2'b10;
  endfunction

  function automatic bit is_active(bit [15:0] address);
    return address[15:14] == 2'b11;
  endfunction

  function automatic bit is_counter(bit [15:0] address);
    return (address >= 16'h0040 && address < 16'h0040 + 16'(4 * COUNTER_COUNT)) ||
        (address >= 16'h00C0 && address < 16'h00C0 + 16'(4 * COUNTER_COUNT));
  endfunction

  function automatic bit is_writable(bit [15:0] address);
    if (address[1:0] != 0) return 0;
    if (is_shadow(address)) return 1;
    return address inside {16'h0010, 16'h0014, 16'h0020, 16'h0400};
  endfunction

  function automatic bit is_readable(bit [15:0] address);
    if (address[1:0] != 0) return 0;
    if (is_shadow(address) || is_active(address) || is_counter(address)) return 1;
    if (address <= 16'h0020) return 1;
    return address >= 16'h0400 && address <= 16'h0418;
  endfunction

  function automatic bit [1:0] window_write_resp(bit [15:0] address);
    return is_writable(address) ? RESP_OKAY : RESP_SLVERR;
  endfunction

  function automatic bit [1:0] window_read(bit [15:0] address, output bit [31:0] data);
    data = 0;
    if (!is_readable(address)) return RESP_SLVERR;
    if (address == 16'h0000) data = 32'h414D_5543;
    else if (address == 16'h0004) data = 32'h0000_0102;
    else if (address == 16'h0008) data = 32'h0000_0009;
    else if (address == 16'h000C) data = {29'd0, commit_outcome};
    else if (is_counter(address)) data = 32'(cycle >> address[5:2]);
    else if (window.exists(address)) data = window[address];
    return RESP_OKAY;
  endfunction

  function automatic void window_write(bit [15:0] address, bit [31:0] data);
    if (window_write_resp(address) != RESP_OKAY) return;
    window[address] = data;
    if (address == 16'h0010) begin
      commit_outcome = OUTCOME_NONE;
      commit_due = cycle + COMMIT_CYCLES;
    end
  endfunction

  // ISSUED WRITES
  // Every write that reaches the window must be one that a master issued
  // and that has not reached it before.
  typedef struct {
    bit jtag;
    bit [15:0] address;
    bit [31:0] data;
  } issued_t;
  issued_t issued[$];
  int window_writes = 0;
  int window_reads = 0;

  function automatic void issue_write(bit from_jtag, bit [15:0] address, bit [31:0] data);
    issued_t entry;
    entry.jtag = from_jtag;
    entry.address = address;
    entry.data = data;
    issued.push_back(entry);
  endfunction

  function automatic void take_write(bit [15:0] address, bit [31:0] data, bit [3:0] strobe);
    int found = find_issued(address, data);
    if (found < 0) fail($sformatf("write of 0x%08h to 0x%04h reached the window unissued", data, address));
    else issued.delete(found);
    if (strobe !== 4'hF) fail($sformatf("write to 0x%04h with strobe %b", address, strobe));
    window_write(address, data);
    window_writes++;
  endfunction

  function automatic int find_issued(bit [15:0] address, bit [31:0] data);
    foreach (issued[i]) if (issued[i].address == address && issued[i].data == data) return i;
    return -1;
  endfunction

  // An access reported as ended must have reached the window before
  function automatic void expect_performed(string what, bit [15:0] address, bit [31:0] data);
    int found = find_issued(address, data);
    if (found >= 0) begin
      fail($sformatf("%s: write of 0x%08h to 0x%04h ended without reaching the window", what,
                     data, address));
      issued.delete(found);
    end
  endfunction

  // An access reported as refused must not reach the window, then or later
  function automatic void expect_dropped(string what, bit [15:0] address, bit [31:0] data);
    int found = find_issued(address, data);
    if (found < 0)
      fail($sformatf("%s: refused write of 0x%08h to 0x%04h reached the window", what, data,
                     address));
    else issued.delete(found);
  endfunction

  function automatic bit [31:0] window_word(bit [15:0] address);
    return window.exists(address) ? window[address] : 32'h0;
  endfunction

  // A bridge write not yet taken is never performed after a core reset
  function automatic void drop_jtag_writes();
    for (int i = issued.size() - 1; i >= 0; i--) if (issued[i].jtag) issued.delete(i);
  endfunction

  // OPEN READS
  // A read is checked against every window state from its issue to its end.
  localparam integer HOST = 0;
  localparam integer BRIDGE = 1;
  bit read_open[2];
  bit [15:0] read_address[2];
  bit [1:0] read_resp[2];
  bit [31:0] read_seen[2][$];

  function automatic void sample_read(int source);
    bit [31:0] data;
    if (!read_open[source]) return;
    read_resp[source] = window_read(read_address[source], data);
    read_seen[source].push_back(data);
  endfunction

  function automatic void open_read(int source, bit [15:0] address);
    read_address[source] = address;
    read_seen[source].delete();
    read_open[source] = 1;
    sample_read(source);
  endfunction

  function automatic bit seen_data(int source, bit [31:0] data);
    for (int i = 0; i < read_seen[source].size(); i++) if (read_seen[source][i] == data) return 1;
    return 0;
  endfunction

`include "tb_dbg_access_cover.svh"
`include "tb_dbg_access_jtag.svh"

  // Writes are dropped when the pin falls, and not over the synchronous
  // release, because an access may be raised in the first cycle after the pin rises.
  always @(negedge rst_n) drop_jtag_writes();

  // CONFIGURATION PORT MODEL
  // Random ready and response delays. AW and W are taken on their own, and
  // the write is performed once both are in.
  bit aw_taken = 0;
  bit w_taken = 0;
  bit [15:0] aw_address;
  bit [31:0] w_data;
  bit [3:0] w_strobe;
  int b_wait = 0;
  bit read_taken = 0;
  bit [15:0] ar_address;
  int r_wait = 0;
  int ready_per_mille = 500;

  always @(posedge clk) begin
    bit [31:0] data;
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("ERROR: watchdog, cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (dbg_error_count > 0) begin
      errors += dbg_error_count;
      dbg_error_count = 0;
    end

    if (!core_rst_n) begin
      window.delete();
      commit_outcome = OUTCOME_NONE;
      commit_due = -1;
      aw_taken = 0;
      w_taken = 0;
      read_taken = 0;
      b_wait = 0;
      r_wait = 0;
      cfg_awready <= 0;
      cfg_wready <= 0;
      cfg_bvalid <= 0;
      cfg_arready <= 0;
      cfg_rvalid <= 0;
    end else begin
      if (cycle == commit_due) commit_outcome = OUTCOME_SWITCHED;

      // write channel
      if (cfg_awvalid && cfg_awready) begin
        aw_taken = 1;
        aw_address = cfg_awaddr;
      end
      if (cfg_wvalid && cfg_wready) begin
        w_taken = 1;
        w_data = cfg_wdata;
        w_strobe = cfg_wstrb;
      end
      if (cfg_bvalid && cfg_bready) begin
        cfg_bvalid <= 0;
        aw_taken = 0;
        w_taken = 0;
      end
      if (aw_taken && w_taken && !cfg_bvalid && b_wait == 0) begin
        take_write(aw_address, w_data, w_strobe);
        b_wait = 1 + $urandom_range(3);
      end
      if (b_wait > 0) begin
        b_wait--;
        if (b_wait == 0) begin
          cfg_bvalid <= 1;
          cfg_bresp <= window_write_resp(aw_address);
        end
      end
      cfg_awready <= !aw_taken && !(cfg_awvalid && cfg_awready) &&
          ($urandom_range(999) < ready_per_mille);
      cfg_wready <= !w_taken && !(cfg_wvalid && cfg_wready) &&
          ($urandom_range(999) < ready_per_mille);

      // read channel
      if (cfg_arvalid && cfg_arready) begin
        read_taken = 1;
        ar_address = cfg_araddr;
        r_wait = 1 + $urandom_range(3);
      end
      if (cfg_rvalid && cfg_rready) begin
        cfg_rvalid <= 0;
        read_taken = 0;
      end
      if (r_wait > 0) begin
        r_wait--;
        if (r_wait == 0) begin
          cfg_rresp <= window_read(ar_address, data);
          cfg_rdata <= data;
          cfg_rvalid <= 1;
          window_reads++;
        end
      end
      cfg_arready <= !read_taken && !(cfg_arvalid && cfg_arready) &&
          ($urandom_range(999) < ready_per_mille);
    end

    sample_read(HOST);
    sample_read(BRIDGE);
    cover_cycle();
  end

  // HOST TASKS
  bit host_aw_hold = 0;         // AW of a host write waits while set

  // A delay of 0 or more cycles sets AW or W apart
  task automatic axil_write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] resp,
                            input bit [3:0] strobe = 4'hF, input int aw_delay = -1,
                            input int w_delay = -1);
    int aw_wait = (aw_delay >= 0) ? aw_delay : $urandom_range(1);
    int w_wait = (w_delay >= 0) ? w_delay : $urandom_range(1);
    issue_write(0, address, data);
    fork
      begin
        repeat (aw_wait) @(posedge clk);
        while (host_aw_hold) @(posedge clk);
        axil_awaddr <= address;
        axil_awvalid <= 1;
        do @(posedge clk); while (axil_awready !== 1'b1);
        axil_awvalid <= 0;
      end
      begin
        repeat (w_wait) @(posedge clk);
        axil_wdata <= data;
        axil_wstrb <= strobe;
        axil_wvalid <= 1;
        do @(posedge clk); while (axil_wready !== 1'b1);
        axil_wvalid <= 0;
      end
    join
    axil_bready <= 1;
    while (axil_bvalid !== 1'b1) @(posedge clk);
    resp = axil_bresp;
    @(posedge clk);
    axil_bready <= 0;
    expect_value($sformatf("host write 0x%04h response", address), resp,
                 window_write_resp(address));
    expect_performed("host write", address, data);
  endtask

  task automatic axil_read(input bit [15:0] address, output bit [31:0] data,
                           output bit [1:0] resp);
    open_read(HOST, address);
    axil_araddr <= address;
    axil_arvalid <= 1;
    do @(posedge clk); while (axil_arready !== 1'b1);
    axil_arvalid <= 0;
    axil_rready <= 1;
    while (axil_rvalid !== 1'b1) @(posedge clk);
    data = axil_rdata;
    resp = axil_rresp;
    @(posedge clk);
    axil_rready <= 0;
    read_open[HOST] = 0;
    expect_value($sformatf("host read 0x%04h response", address), resp, read_resp[HOST]);
    if (resp == RESP_OKAY && !seen_data(HOST, data))
      fail($sformatf("host read 0x%04h gave 0x%08h, window 0x%08h", address, data,
                     read_seen[HOST][0]));
  endtask

  task automatic write_reg(string name, bit [31:0] data, int index = 0, int sub = 0);
    bit [1:0] resp;
    axil_write(reg_address(name, index, sub), data, resp);
  endtask

  task automatic read_reg(string name, output bit [31:0] data, input int index = 0,
                          input int sub = 0);
    bit [1:0] resp;
    axil_read(reg_address(name, index, sub), data, resp);
  endtask

  // RESETS
  task automatic reset_dut(int hold = 8);
    rst_n <= 0;
    jtag_trst_n <= 0;
    repeat (hold) @(posedge clk);
    rst_n <= 1;
    jtag_trst_n <= 1;
    @(posedge clk);
    reset_release = cycle;
  endtask

  task automatic core_reset(int hold);
    rst_n <= 0;
    repeat (hold) @(posedge clk);
    rst_n <= 1;
    reset_release = cycle + 1;
  endtask

  task automatic finish_test();
    if (dbg_error_count > 0) begin
      errors += dbg_error_count;
      dbg_error_count = 0;
    end
    $display("bridge accesses %0d, busy passes %0d, window writes %0d, window reads %0d",
             jtag_accesses, jtag_busy_retries, window_writes, window_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
  endtask

`include "tb_dbg_access_tests.svh"

  initial begin
    first_error = $test$plusargs("first_error");
    random_start = $test$plusargs("random_start");
    debugger.random_start = random_start;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    if (!$value$plusargs("test=%s", test_name)) test_name = "jtag_csr";
    // both resets fall before the first clock edge
    #1;
    rst_n = 1'b0;
    jtag_trst_n = 1'b0;
    $display("test %s", test_name);
    run_test(test_name);
  end

endmodule
