module tb_dbg_models;

  import amu_dbg_tb_pkg::*;

  localparam [31:0] PEER_IDCODE = 32'h1A5C_E0F3;
  localparam integer PEER_IR_W = 5;
  localparam [PEER_IR_W-1:0] PEER_IR_IDCODE = 5'h01;
  localparam [PEER_IR_W-1:0] PEER_IR_USER = 5'h0A;
  localparam integer PEER_USER_W = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  always #2 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  amu_jtag_if jtag ();
  amu_spy_if spy (
      .clk(clk),
      .rst_n(rst_n)
  );
  amu_xtrig_if xtrig ();

  // TAP PEER
  tap_state_e peer_state = TAP_RESET;
  logic [PEER_IR_W-1:0] peer_ir = PEER_IR_IDCODE;
  logic [PEER_IR_W-1:0] peer_ir_shift;
  logic [PEER_USER_W-1:0] peer_dr_shift;
  logic [PEER_USER_W-1:0] peer_user = '0;
  logic peer_tdo = 1'b0;
  logic peer_oe = 1'b0;

  function automatic int peer_dr_length(logic [PEER_IR_W-1:0] ir);
    if (ir == PEER_IR_IDCODE) return 32;
    if (ir == PEER_IR_USER) return PEER_USER_W;
    return 1;
  endfunction

  always @(posedge jtag.tck or negedge jtag.trst_n) begin
    if (!jtag.trst_n) begin
      peer_state <= TAP_RESET;
      peer_ir <= PEER_IR_IDCODE;
    end else begin
      case (peer_state)
        TAP_RESET: peer_ir <= PEER_IR_IDCODE;
        TAP_CAPTURE_IR: peer_ir_shift <= {{(PEER_IR_W - 2) {1'b0}}, 2'b01};
        TAP_SHIFT_IR: peer_ir_shift <= {jtag.tdi, peer_ir_shift[PEER_IR_W-1:1]};
        TAP_UPDATE_IR: peer_ir <= peer_ir_shift;
        TAP_CAPTURE_DR:
        if (peer_ir == PEER_IR_IDCODE) peer_dr_shift <= {{(PEER_USER_W - 32) {1'b0}}, PEER_IDCODE};
        else if (peer_ir == PEER_IR_USER) peer_dr_shift <= peer_user;
        else peer_dr_shift <= '0;
        TAP_SHIFT_DR: begin
          peer_dr_shift <= peer_dr_shift >> 1;
          peer_dr_shift[peer_dr_length(peer_ir)-1] <= jtag.tdi;
        end
        TAP_UPDATE_DR: if (peer_ir == PEER_IR_USER) peer_user <= peer_dr_shift;
        default: ;
      endcase
      peer_state <= tap_next(peer_state, jtag.tms);
    end
  end

  always @(negedge jtag.tck or negedge jtag.trst_n) begin
    if (!jtag.trst_n) begin
      peer_oe <= 1'b0;
      peer_tdo <= 1'b0;
    end else begin
      peer_oe <= (peer_state == TAP_SHIFT_IR || peer_state == TAP_SHIFT_DR);
      peer_tdo <= (peer_state == TAP_SHIFT_IR) ? peer_ir_shift[0] : peer_dr_shift[0];
    end
  end

  assign jtag.tdo = peer_tdo;
  assign jtag.tdo_oe = peer_oe;

  // AXI4 SLAVE PEER
  // Answers every read with data made from the address and beat, every write
  // with OKAY after its last beat, with random readies and valids.
  typedef struct {
    bit [3:0] id;
    bit [19:0] address;
    int beats;
  } peer_burst_t;
  peer_burst_t peer_reads[$];
  peer_burst_t peer_writes[$];
  int peer_beat = 0;
  int peer_w_beats = 0;
  int peer_bursts_written = 0;

  function automatic bit [63:0] peer_word(bit [19:0] address, int beat);
    return {12'hABC, address, 32'(beat)} ^ 64'h5A5A_0000_0000_0000;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    peer_burst_t burst;
    spy.arready <= 1'b0;
    spy.awready <= 1'b0;
    spy.wready <= 1'b0;
    if (!rst_n) begin
      spy.rvalid <= 1'b0;
      spy.bvalid <= 1'b0;
      peer_reads.delete();
      peer_writes.delete();
      peer_beat = 0;
      peer_w_beats = 0;
    end else begin
      if (spy.arvalid && spy.arready) begin
        burst.id = spy.arid;
        burst.address = spy.araddr;
        burst.beats = spy.arlen + 1;
        peer_reads.push_back(burst);
      end
      if (spy.awvalid && spy.awready) begin
        burst.id = spy.awid;
        burst.address = spy.awaddr;
        burst.beats = spy.awlen + 1;
        peer_writes.push_back(burst);
      end
      if (spy.wvalid && spy.wready) begin
        peer_w_beats++;
        if (spy.wlast) peer_bursts_written++;
      end
      if (spy.rvalid && spy.rready) begin
        peer_beat++;
        if (peer_beat == peer_reads[0].beats) begin
          void'(peer_reads.pop_front());
          peer_beat = 0;
        end
      end
      if (spy.bvalid && spy.bready) begin
        void'(peer_writes.pop_front());
        peer_bursts_written--;
      end

      if (!spy.rvalid || spy.rready) begin
        if (peer_reads.size() > 0 && $urandom_range(3) != 0) begin
          spy.rvalid <= 1'b1;
          spy.rid <= peer_reads[0].id;
          spy.rdata <= peer_word(peer_reads[0].address, peer_beat);
          spy.rresp <= 2'b00;
          spy.rlast <= (peer_beat == peer_reads[0].beats - 1);
        end else spy.rvalid <= 1'b0;
      end
      if (!spy.bvalid || spy.bready) begin
        if (spy.bvalid && spy.bready) spy.bvalid <= 1'b0;
        else if (peer_writes.size() > 0 && peer_bursts_written > 0) begin
          spy.bvalid <= 1'b1;
          spy.bid <= peer_writes[0].id;
          spy.bresp <= 2'b10;
        end
      end
      spy.arready <= ($urandom_range(2) == 0) && !(spy.arvalid && spy.arready);
      spy.awready <= ($urandom_range(2) == 0) && !(spy.awvalid && spy.awready);
      spy.wready <= ($urandom_range(1) == 0);
    end
  end

  // CROSS-TRIGGER PEER
  // The chip side of each port: acknowledges remote requests after a few
  // cycles and sends requests on demand.
  logic [3:0] chip_req = '0;
  logic [3:0] chip_ack = '0;
  assign xtrig.req_o = chip_req;
  assign xtrig.ack_o = chip_ack;

  always @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      if (xtrig.wired[p]) chip_ack[p] <= 1'b0;
      else if (xtrig.req_i[p] && !chip_ack[p] && $urandom_range(3) == 0) chip_ack[p] <= 1'b1;
      else if (!xtrig.req_i[p] && chip_ack[p] && $urandom_range(3) == 0) chip_ack[p] <= 1'b0;
    end
  end

  task automatic chip_send(int p);
    @(posedge clk);
    if (xtrig.wired[p]) begin
      chip_req[p] <= 1'b1;
      repeat (4) @(posedge clk);
      chip_req[p] <= 1'b0;
      return;
    end
    while (xtrig.ack_i[p] !== 1'b0) @(posedge clk);
    chip_req[p] <= 1'b1;
    do @(posedge clk); while (xtrig.ack_i[p] !== 1'b1);
    chip_req[p] <= 1'b0;
    do @(posedge clk); while (xtrig.ack_i[p] !== 1'b0);
  endtask

  // TESTS
  amu_jtag_driver debugger = new(jtag);
  amu_axi_master master = new(spy);
  amu_xtrig_pad pads[4];
  int local_errors = 0;

  always @(posedge clk) master.step();

  function automatic void expect_value(string what, longint seen, longint expected);
    if (seen != expected) begin
      local_errors++;
      $display("ERROR: %s: 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endfunction

  task automatic jtag_checks();
    jtag_bits_t captured;
    jtag_bits_t value;
    debugger.stop_per_mille = 300;
    debugger.mid_stop_per_mille = 20;
    debugger.trst();
    debugger.reset_tms();

    // IDCODE selected by reset
    debugger.scan_dr('0, 32, captured);
    expect_value("IDCODE", captured[31:0], PEER_IDCODE);

    // BYPASS delays by one bit and captures 0
    debugger.scan_ir('1, PEER_IR_W, captured);
    expect_value("IR capture", captured[1:0], 2'b01);
    value = jtag_bits_t'(64'hF00D_CAFE_1234_5678);
    debugger.scan_dr(value, 65, captured);
    expect_value("BYPASS", captured[64:0], {value[63:0], 1'b0});

    // user register written and read back at random TCK rates
    debugger.scan_ir(jtag_bits_t'(PEER_IR_USER), PEER_IR_W, captured);
    for (int i = 0; i < 20; i++) begin
      jtag_bits_t previous = value;
      debugger.set_mhz(real'($urandom_range(5, 50)));
      value = {$urandom, $urandom};
      value[JTAG_MAX_BITS-1:PEER_USER_W] = '0;
      debugger.scan_dr(value, PEER_USER_W, captured);
      if (i > 0) expect_value("user register", captured[PEER_USER_W-1:0], previous[PEER_USER_W-1:0]);
    end

    // TRST in the middle of a scan returns to IDCODE
    fork
      debugger.scan_dr(value, PEER_USER_W, captured);
      begin
        #(real'($urandom_range(100, 400)));
        jtag.trst_n = 1'b0;
      end
    join_any
    wait fork;
    #50;
    jtag.trst_n = 1'b1;
    debugger.state = TAP_RESET;
    debugger.move(1'b0);
    debugger.scan_dr('0, 32, captured);
    expect_value("IDCODE after TRST", captured[31:0], PEER_IDCODE);
  endtask

  task automatic axi_checks();
    amu_axi_burst bursts[$];
    amu_axi_burst burst;
    bit [63:0] data[$];
    // Queue one edge after the reset release. The master's step at the
    // releasing edge still sees reset low and drops every burst queued
    // before it runs, as Verilator schedules it after this task.
    @(posedge clk);
    for (int i = 0; i < 40; i++)
      bursts.push_back(master.read_start(4'($urandom), 20'($urandom) & 20'hFFFF8,
                                         $urandom_range(1, 16)));
    foreach (bursts[i]) begin
      master.wait_done(bursts[i]);
      expect_value("beats", bursts[i].data.size(), bursts[i].length);
      foreach (bursts[i].data[b])
        expect_value("read data", bursts[i].data[b], peer_word(bursts[i].address, b));
    end
    for (int i = 0; i < 10; i++) begin
      data.delete();
      repeat ($urandom_range(1, 8)) data.push_back({$urandom, $urandom});
      master.write(4'(i), 20'h00100 + 20'(i * 64), data, burst);
      expect_value("write response", burst.resp[0], AXI_SLVERR);
    end
  endtask

  task automatic pad_checks();
    foreach (pads[p]) begin
      pads[p] = new(xtrig, p);
      pads[p].set_mode(p % 2 == 0 ? PAD_FOUR_PHASE : PAD_WIRE_OR);
      if (p == 2) begin
        pads[p].ack_min_ns = 500;
        pads[p].ack_max_ns = 2000;
      end
      fork
        automatic amu_xtrig_pad pad = pads[p];
        pad.watch();
      join_none
    end
    for (int p = 0; p < 4; p++) begin
      repeat (3) chip_send(p);
      repeat (3) pads[p].send();
    end
    #3000;
    foreach (pads[p]) begin
      expect_value($sformatf("port %0d requests received", p), pads[p].received, 3);
      expect_value($sformatf("port %0d requests sent", p), pads[p].sent, 3);
    end
  endtask

  initial begin
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      jtag_checks();
      axi_checks();
      pad_checks();
    join
    if (local_errors == 0 && dbg_error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      // Some simulators run on past $finish to the end of the time step
      $display("TEST FAILED: %0d errors", local_errors + dbg_error_count);
      $fatal(1, "test failed");
    end
  end

  always @(posedge clk)
    if (cycle > 1000000) begin
      $display("ERROR: watchdog, cycle %0d", cycle);
      $fatal(1, "watchdog");
    end

endmodule
