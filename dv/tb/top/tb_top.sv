module tb_top;

  import amu_model_pkg::*;
  import amu_regs_pkg::*;

  localparam integer FRAME_WORDS = NUM_ROWS + 3;
  localparam integer ORBIT_CYCLES = ORBIT_CROSSINGS * CYCLES_PER_CROSSING;
  localparam integer SCHED_DEPTH = 512;
  localparam integer MAX_PRINTED = 30;

  // fault kinds
  localparam integer F_OFF = 0;
  localparam integer F_CRC = 1;
  localparam integer F_DROP = 2;
  localparam integer F_NO_SOF = 3;
  localparam integer F_BCID = 4;
  localparam integer F_NUMBER = 5;
  localparam integer F_ROW_CTRL = 6;

  // CLOCK, RESET AND CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  longint reset_release = 0;
  bit clk_run = 1'b1;           // cleared to stop the clock low
  bit random_start = 1'b0;      // the design starts from random values
  always #2 clk = clk_run ? ~clk : 1'b0;

  // DUT PORTS
  logic tmg_bc = 0;
  logic tmg_orbit = 0;
  logic tmg_accept = 0;
  logic tmg_resync = 0;
  logic [NUM_LINKS*LINK_W-1:0] lnk_data = '0;
  logic [NUM_LINKS-1:0] lnk_ctrl = '1;
  wire [OFM_LINKS*OFM_W-1:0] ofm_data;
  wire [OFM_LINKS-1:0] ofm_valid;
  wire [OFM_LINKS-1:0] ofm_sof;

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

  logic jtag_trst_n = 1'b1;
  wire irq;

`include "tb_top_dbg_ports.svh"

  amu_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tmg_bc_i(tmg_bc),
      .tmg_orbit_i(tmg_orbit),
      .tmg_accept_i(tmg_accept),
      .tmg_resync_i(tmg_resync),
      .lnk_data_i(lnk_data),
      .lnk_ctrl_i(lnk_ctrl),
      .ofm_data_o(ofm_data),
      .ofm_valid_o(ofm_valid),
      .ofm_sof_o(ofm_sof),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i(axil_awaddr),
      .s_axil_awprot_i(3'b000),
      .s_axil_wvalid_i(axil_wvalid),
      .s_axil_wready_o(axil_wready),
      .s_axil_wdata_i(axil_wdata),
      .s_axil_wstrb_i(axil_wstrb),
      .s_axil_bvalid_o(axil_bvalid),
      .s_axil_bready_i(axil_bready),
      .s_axil_bresp_o(axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i(axil_araddr),
      .s_axil_arprot_i(3'b000),
      .s_axil_rvalid_o(axil_rvalid),
      .s_axil_rready_i(axil_rready),
      .s_axil_rdata_o(axil_rdata),
      .s_axil_rresp_o(axil_rresp),
      .s_axi_awid_i(spy.awid),
      .s_axi_awaddr_i(spy.awaddr),
      .s_axi_awlen_i(spy.awlen),
      .s_axi_awsize_i(spy.awsize),
      .s_axi_awburst_i(spy.awburst),
      .s_axi_awvalid_i(spy.awvalid),
      .s_axi_awready_o(spy.awready),
      .s_axi_wdata_i(spy.wdata),
      .s_axi_wstrb_i(spy.wstrb),
      .s_axi_wlast_i(spy.wlast),
      .s_axi_wvalid_i(spy.wvalid),
      .s_axi_wready_o(spy.wready),
      .s_axi_bid_o(spy.bid),
      .s_axi_bresp_o(spy.bresp),
      .s_axi_bvalid_o(spy.bvalid),
      .s_axi_bready_i(spy.bready),
      .s_axi_arid_i(spy.arid),
      .s_axi_araddr_i(spy.araddr),
      .s_axi_arlen_i(spy.arlen),
      .s_axi_arsize_i(spy.arsize),
      .s_axi_arburst_i(spy.arburst),
      .s_axi_arvalid_i(spy.arvalid),
      .s_axi_arready_o(spy.arready),
      .s_axi_rid_o(spy.rid),
      .s_axi_rdata_o(spy.rdata),
      .s_axi_rresp_o(spy.rresp),
      .s_axi_rlast_o(spy.rlast),
      .s_axi_rvalid_o(spy.rvalid),
      .s_axi_rready_i(spy.rready),
      .jtag_tck_i(jtag.tck),
      .jtag_trst_ni(jtag_trst_n && jtag.trst_n),
      .jtag_tms_i(jtag.tms),
      .jtag_tdi_i(jtag.tdi),
      .jtag_tdo_o(jtag.tdo),
      .jtag_tdo_oe_o(jtag.tdo_oe),
      .dbg_disable_i(dbg_disable),
      .xtrig_req_o(xtrig.req_o),
      .xtrig_ack_i(xtrig.ack_i),
      .xtrig_req_i(xtrig.req_i),
      .xtrig_ack_o(xtrig.ack_o),
      .irq_o(irq)
  );

  // ERRORS
  int errors = 0;
  string test_name;
  string scenario = "";         // scenario of a suite run, named in its errors

  int printed = 0;

  bit first_error = 0;          // +first_error ends the run at its first error

  function automatic void fail(string message);
    errors++;
    printed++;
    if (scenario != "") message = {scenario, ": ", message};
    if (printed <= MAX_PRINTED) $display("ERROR: cycle %0d: %s", cycle, message);
    if (printed == MAX_PRINTED) $display("ERROR: further errors are counted only");
    if (first_error) $fatal(1, "stopped at the first error");
  endfunction

  amu_model model = new();

  // TIMING RECEIVER STATE
  longint next_orbit = -1;
  int bc_phase = 0;
  longint resync_at = -1;
  int accept_per_mille = 0;

  // LINK TRANSMITTER STATE
  bit traffic_enable = 0;
  bit tx_anchored = 0;
  longint tx_now = 0;
  longint tx_anchor = 0;
  longint tx_slot = 0;          // global slot count, gives the link event number
  int tx_orbit_slot = 0;
  bit [31:0] tx_base = 32'h0000_1000;
  int tx_window = LNK_WINDOW_RESET;
  bit link_on[NUM_LINKS];
  int link_skew[NUM_LINKS];
  int fault_per_mille = 0;
  bit fixed_grid = 0;
  bit accuracy_grid = 0;        // events from the accuracy generator
  bit tx_finish_frames = 0;     // at a phase move, frames already begun run to their end
  int tx_ahead = 0;             // extra cycles the transmitters run ahead of their slots
  bit tx_ignore_marker = 0;     // the transmitters keep their slots at a marker
  bit [15:0] grid[NUM_ROWS][NUM_PHI];
  bit [32:0] sched[SCHED_DEPTH][NUM_LINKS];
  longint sched_cycle[SCHED_DEPTH];

  typedef struct {
    longint slot;
    int link;
    int kind;
    int arg;
  } fault_t;
  fault_t faults[$];

  longint number_anchor_start = 0;   // a slot start and its transmitter slot index
  longint number_anchor_slot = 0;

  // Start of the slot ahead slots from the one in progress, read just after an edge
  function automatic longint slot_start_ahead(int ahead);
    return tx_anchor + ((cycle - tx_anchor) / SLOT_CYCLES + ahead) * SLOT_CYCLES;
  endfunction

  function automatic longint tx_index_at(longint start);
    return number_anchor_slot + (start - number_anchor_start) / SLOT_CYCLES;
  endfunction

  function automatic bit [31:0] number_at(longint start);
    return tx_base + 32'(tx_index_at(start));
  endfunction

  function automatic longint tag_of(longint start);
    return start + tx_window + LNK_DLY;
  endfunction

  function automatic void add_fault(longint start, int link, int kind, int arg = 0);
    fault_t fault;
    fault.slot = tx_index_at(start);
    fault.link = link;
    fault.kind = kind;
    fault.arg = arg;
    faults.push_back(fault);
  endfunction

  // TOWER CONTENT
  function automatic void random_grid();
    int clusters;
    int eta;
    int phi;
    for (int r = 0; r < NUM_ROWS; r++)
      for (int p = 0; p < NUM_PHI; p++) begin
        grid[r][p] = '0;
        if ($urandom_range(15) == 0) grid[r][p][8:0] = 9'($urandom_range(1, 8));
        grid[r][p][15:9] = $urandom;
      end
    clusters = $urandom_range(2, 6);
    for (int i = 0; i < clusters; i++) begin
      eta = $urandom_range(NUM_ROWS - 1);
      phi = $urandom_range(NUM_PHI - 1);
      for (int d = -1; d <= 1; d++)
        for (int k = -1; k <= 1; k++)
          if (eta + d >= 0 && eta + d < NUM_ROWS)
            grid[eta+d][(phi+k+NUM_PHI)%NUM_PHI][8:0] = $urandom_range(1, 60);
      grid[eta][phi][8:0] = $urandom_range(30, 300);
    end
    if ($urandom_range(39) == 0) grid[$urandom_range(NUM_ROWS - 1)][$urandom_range(NUM_PHI - 1)][8:0] = 511;
  endfunction

  // LINK FRAMES
  function automatic void place(longint at, int link, bit ctrl, bit [31:0] data);
    int index = int'(at % SCHED_DEPTH);
    if (at <= tx_now) return;
    if (sched_cycle[index] != at) begin
      for (int l = 0; l < NUM_LINKS; l++) sched[index][l] = {1'b1, LNK_IDLE_WORD};
      sched_cycle[index] = at;
    end
    sched[index][link] = {ctrl, data};
  endfunction

  function automatic void clear_schedule_after(longint at);
    foreach (sched_cycle[i]) if (sched_cycle[i] > at) sched_cycle[i] = -1;
  endfunction

  // Each link keeps the rest of a frame begun by cycle at and drops every later frame
  function automatic void drop_unbegun_frames(longint at);
    bit dropping[NUM_LINKS];
    foreach (dropping[l]) dropping[l] = 0;
    for (longint t = at + 1; t < at + SCHED_DEPTH; t++) begin
      int index = int'(t % SCHED_DEPTH);
      if (sched_cycle[index] != t) continue;
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (sched[index][l][32] && sched[index][l][31:24] == LNK_SOF_CODE) dropping[l] = 1;
        if (dropping[l]) sched[index][l] = {1'b1, LNK_IDLE_WORD};
      end
    end
  endfunction

  // Frames of every link for the slot that starts in cycle start
  function automatic void send_slot(longint start);
    bit [31:0] word[FRAME_WORDS];
    bit ctrl[FRAME_WORDS];
    bit [31:0] crc;
    bit [11:0] bcid;
    bit [31:0] number;
    int kind;
    int arg;
    longint sof;

    bcid = slot_crossing_id(tx_orbit_slot);
    number = tx_base + 32'(tx_slot);
    if (accuracy_grid) accuracy_event_grid();
    else if (!fixed_grid) random_grid();
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (!link_on[l]) continue;
      kind = -1;
      arg = 0;
      foreach (faults[i])
        if (faults[i].slot == tx_slot && faults[i].link == l) begin
          kind = faults[i].kind;
          arg = faults[i].arg;
        end
      if (kind < 0 && fault_per_mille > 0 && $urandom_range(999) < fault_per_mille) begin
        kind = $urandom_range(F_ROW_CTRL);
        arg = (kind == F_DROP) ? $urandom_range(2, NUM_ROWS + 2)
            : (kind == F_ROW_CTRL) ? $urandom_range(2, NUM_ROWS + 2) : 1 << $urandom_range(31);
      end
      if (kind == F_OFF) continue;
      if (kind == F_DROP) cover_link_drop(number, l);

      word[0] = {LNK_SOF_CODE, 12'h0, bcid};
      if (kind == F_BCID) word[0][11:0] = (bcid + 1) % ORBIT_CROSSINGS;
      word[1] = number;
      if (kind == F_NUMBER) word[1] = number ^ arg;
      for (int r = 0; r < NUM_ROWS; r++) word[2+r] = {grid[r][2*l+1], grid[r][2*l]};
      crc = 32'h0;
      for (int w = 0; w < NUM_ROWS + 2; w++) crc = crc32_word(crc, {32'h0, word[w]}, 4);
      word[NUM_ROWS+2] = (kind == F_CRC) ? crc ^ 32'h0000_0100 : crc;
      foreach (ctrl[w]) ctrl[w] = (w == 0);
      if (kind == F_NO_SOF) begin
        word[0] = LNK_IDLE_WORD;
      end
      if (kind == F_DROP)
        for (int w = arg; w < FRAME_WORDS; w++) begin
          word[w] = LNK_IDLE_WORD;
          ctrl[w] = 1;
        end
      if (kind == F_ROW_CTRL) ctrl[arg] = 1;

      sof = start + tx_window - link_skew[l];
      for (int w = 0; w < FRAME_WORDS; w++) place(sof + w, l, ctrl[w], word[w]);
    end
    tx_slot++;
    tx_orbit_slot++;
  endfunction

  // HOST PORT MONITOR
  bit aw_held = 0;
  bit w_held = 0;
  bit [15:0] held_address;
  bit [31:0] held_data;
  bit [3:0] held_strobe;
  bit [1:0] expected_bresp[$];
  bit [15:0] read_address;
  bit [31:0] read_expected;
  bit [31:0] read_care;
  bit [1:0] read_resp;
  bit read_open = 0;
  longint read_accepted;
  bit [31:0] read_seen_data[$];
  bit [31:0] read_seen_care[$];
  longint last_write_accept = -1;
  bit host_ready_seen = 0;

  function automatic void host_monitor(longint c);
    bit [31:0] expected;
    bit [31:0] care;
    bit [1:0] resp;
    bit in_flight;
    if (axil_awready || axil_wready || axil_arready) begin
      if (!host_ready_seen) model.sweep_done = 1;
      host_ready_seen = 1;
    end
    if (axil_awvalid && axil_awready) begin
      if (aw_held) fail("second AW before the write completed");
      aw_held = 1;
      held_address = axil_awaddr;
    end
    if (axil_wvalid && axil_wready) begin
      if (w_held) fail("second W before the write completed");
      w_held = 1;
      held_data = axil_wdata;
      held_strobe = axil_wstrb;
    end
    if (aw_held && w_held) begin
      in_flight = commit_names_flight(held_address, held_data);
      expected_bresp.push_back(model.host_write(c, held_address, held_data, held_strobe));
      if (in_flight && model.last_refusal == OUTCOME_TOO_LATE) cover_commit_in_flight();
      cover_host_write(held_address, held_data);
      last_write_accept = c;
      aw_held = 0;
      w_held = 0;
    end
    if (axil_bvalid && axil_bready) begin
      if (expected_bresp.size() == 0) fail("write response without a write");
      else begin
        resp = expected_bresp.pop_front();
        if (axil_bresp !== resp)
          fail($sformatf("write response %0d, expected %0d", axil_bresp, resp));
      end
    end
    // The design may sample a register in any cycle between AR and R, so
    // every model state of that interval is an acceptable answer.
    if (axil_arvalid && axil_arready) begin
      read_address = axil_araddr;
      read_accepted = c;
      read_resp = model.host_read(axil_araddr, read_expected, read_care);
      read_open = 1;
      read_seen_data.delete();
      read_seen_care.delete();
    end
    if (read_open) begin
      void'(model.host_read(read_address, expected, care));
      read_seen_data.push_back(expected);
      read_seen_care.push_back(care);
    end
    if (axil_rvalid && axil_rready) begin
      bit matched = 0;
      read_open = 0;
      model.ecc_bus_read(read_address, read_accepted, c);
      if (model.verbose)
        $display("host: cycle %0d read 0x%04h = 0x%08h", c, read_address, axil_rdata);
      foreach (read_seen_data[i])
        if (((axil_rdata ^ read_seen_data[i]) & read_seen_care[i]) == 0) matched = 1;
      if (axil_rresp !== read_resp)
        fail($sformatf("read 0x%04h response %0d, expected %0d", read_address, axil_rresp,
                       read_resp));
      else if (read_resp == RESP_OKAY && !matched)
        fail($sformatf("read 0x%04h gave 0x%08h, expected 0x%08h (bits 0x%08h)", read_address,
                       axil_rdata, read_expected, read_care));
      cover_host_read(read_address, axil_rdata, axil_rresp);
    end
  endfunction

  // GLOBAL-TRIGGER SINK
  bit in_frame = 0;
  int frame_index;
  longint frame_start;
  bit [63:0] frame_words[OFM_LINKS][OFM_FRAME_WORDS];
  int frames_checked = 0;
  int taus_checked = 0;         // non-zero τ list words compared
  int lrjs_checked = 0;         // non-zero large-radius list words compared
  int shifted_frames = 0;
  int latency_fixed = -1;
  int latency_actual = -1;
  bit latency_actual_constant = 1;
  bit [31:0] last_number;
  bit [63:0] last_header0;
  bit [63:0] last_header1[OFM_LINKS];
  bit [31:0] last_jets[$];
  bit [63:0] header0_of[bit [31:0]];
  bit [63:0] header1_of[bit [31:0]];
  bit [63:0] first_header0[$];
  typedef bit [63:0] frame_t[OFM_LINKS][OFM_FRAME_WORDS];
  frame_t frame_of[bit [31:0]];
  int dump_file = 0;            // accuracy dump, open while non-zero
  int dumped_events = 0;

  function automatic bit frame_matches(amu_event ev);
    foreach (frame_words[k, w]) if (frame_words[k][w] !== ev.frame[k][w]) return 0;
    return 1;
  endfunction

  function automatic void finish_frame(longint c);
    amu_event expected;
    bit [31:0] crc;
    int fixed;
    int actual;

    for (int k = 0; k < OFM_LINKS; k++) begin
      crc = 32'h0;
      for (int w = 0; w < 2 + OFM_PAYLOAD_WORDS; w++) crc = crc32_word(crc, frame_words[k][w], 8);
      if (model.verbose && k == 0)
        $display("sink: cycle %0d frame 0x%016h 0x%016h 0x%016h 0x%016h", c, frame_words[0][0],
                 frame_words[0][1], frame_words[0][2], frame_words[1][2]);
      // bit 32 is the saturation state and lies outside the CRC
      if (frame_words[k][OFM_FRAME_WORDS-1][31:0] !== crc ||
          frame_words[k][OFM_FRAME_WORDS-1][63:33] !== '0)
        fail($sformatf("output link %0d CRC word 0x%016h, expected 0x%08h", k,
                       frame_words[k][OFM_FRAME_WORDS-1], crc));
    end

    last_header0 = frame_words[0][0];
    foreach (last_header1[k]) last_header1[k] = frame_words[k][1];
    last_number = frame_words[0][0][31:0];
    last_jets.delete();
    for (int i = 0; i < TOP_N; i++)
      last_jets.push_back(frame_words[(i % 8) / 2][2+i/8] >> (32 * (i % 2)));

    if (model.frames.size() == 0) begin
      fail($sformatf("frame of event 0x%08h not expected (duplicate or extra)", last_number));
      return;
    end
    expected = model.frames.pop_front();
    if (expected.alt != null && !frame_matches(expected) && frame_matches(expected.alt))
      expected = expected.alt;
    if (expected.frame_start != frame_start) begin
      shifted_frames++;
      if (shifted_frames == 1)
        fail($sformatf("frame of event 0x%08h shifted: starts in cycle %0d, expected %0d",
                       expected.number, frame_start, expected.frame_start));
      else errors++;
    end
    for (int k = 0; k < OFM_LINKS; k++)
      for (int w = 0; w < OFM_FRAME_WORDS; w++)
        if (frame_words[k][w] !== expected.frame[k][w])
          fail($sformatf("event 0x%08h link %0d word %0d: 0x%016h, expected 0x%016h",
                         expected.number, k, w, frame_words[k][w], expected.frame[k][w]));
    if (dump_file != 0) dump_event(expected);
    cover_frame(expected);

    fixed = int'(c - expected.trailer_cycle);
    if (latency_fixed < 0) latency_fixed = fixed;
    else if (fixed != latency_fixed)
      fail($sformatf("fixed latency %0d, earlier %0d", fixed, latency_fixed));
    if (expected.last_word_cycle >= 0) begin
      actual = int'(c - expected.last_word_cycle);
      if (latency_actual < 0) latency_actual = actual;
      else if (actual != latency_actual) latency_actual_constant = 0;
    end
    header0_of[expected.number] = frame_words[0][0];
    header1_of[expected.number] = frame_words[0][1];
    frame_of[expected.number] = frame_words;
    if (first_header0.size() < 8) first_header0.push_back(frame_words[0][0]);
    frames_checked++;
    foreach (expected.tau_words[i]) if (expected.tau_words[i] != 0) taus_checked++;
    foreach (expected.lrj_words[i]) if (expected.lrj_words[i] != 0) lrjs_checked++;
  endfunction

  function automatic void sink(longint c);
    bit all_valid = (ofm_valid === {OFM_LINKS{1'b1}});
    if (ofm_valid !== '0 && !all_valid) fail($sformatf("ofm_valid_o 0x%0h split", ofm_valid));
    if (ofm_sof !== '0 && ofm_sof !== {OFM_LINKS{1'b1}})
      fail($sformatf("ofm_sof_o 0x%0h split", ofm_sof));
    if (ofm_sof !== '0 && !all_valid) fail("ofm_sof_o without ofm_valid_o");
    if (ofm_valid === '0 && ofm_data !== '0) fail("ofm_data_o not zero outside a frame");

    if (in_frame) begin
      if (!all_valid || ofm_sof !== '0) begin
        fail($sformatf("frame broken at word %0d", frame_index));
        in_frame = 0;
      end else begin
        for (int k = 0; k < OFM_LINKS; k++) frame_words[k][frame_index] = ofm_data[k*OFM_W+:OFM_W];
        frame_index++;
        if (frame_index == OFM_FRAME_WORDS) begin
          in_frame = 0;
          finish_frame(c);
        end
      end
    end else if (all_valid) begin
      if (ofm_sof !== {OFM_LINKS{1'b1}}) fail("ofm_valid_o without a start of frame");
      else begin
        in_frame = 1;
        frame_start = c;
        frame_index = 1;
        for (int k = 0; k < OFM_LINKS; k++) frame_words[k][0] = ofm_data[k*OFM_W+:OFM_W];
      end
    end

    // lost frames, with room for a shifted one to be reported as such
    while (model.frames.size() > 0 && model.frames[0].frame_start < c - 2 * OFM_FRAME_WORDS - 64)
    begin
      amu_event lost = model.frames.pop_front();
      fail($sformatf("frame of event 0x%08h (slot start %0d) lost", lost.number,
                     lost.slot_start));
    end
  endfunction

  // CYCLE LOOP
  longint watchdog_cycles = 400000;

  always @(posedge clk) begin
    longint c;
    int index;
    bit [32:0] entry;
    c = cycle;
    if (!rst_n) begin
      model.reset();
      in_frame = 0;
      first_header0.delete();
      aw_held = 0;
      w_held = 0;
      expected_bresp.delete();
      host_ready_seen = 0;
      read_open = 0;
      cover_reset();
      // From a random start an internal reset drawn asserted has no edge, so
      // the flops behind it take their reset value at the first clock edge.
      if ((!random_start || c > 0) &&
          (axil_awready !== 1'b0 || axil_wready !== 1'b0 || axil_arready !== 1'b0))
        fail($sformatf("host port ready during reset (aw %b w %b ar %b)", axil_awready,
                       axil_wready, axil_arready));
    end else begin
      model.sample_links(c, lnk_data, lnk_ctrl);
      cover_before_tick();
      model.tick(c);
      cover_after_tick(c);
      host_monitor(c);
      cover_timing();
      model.timing(c, tmg_bc, tmg_orbit, tmg_accept, tmg_resync);
      sink(c);
    end
    dbg_cycle(c);
    cover_cycle();

    // transmitters, two cycles ahead so that a frame can lead its slot by 17
    // under WINDOW 16, and tx_ahead more under a smaller WINDOW
    tx_now = c;
    if (traffic_enable && next_orbit == c + 1 + tx_ahead && !tx_ignore_marker) begin
      if (!tx_anchored || (c + 2 + tx_ahead - tx_anchor) % SLOT_CYCLES != 0) begin
        if (tx_finish_frames && tx_anchored) drop_unbegun_frames(c + 1);
        else clear_schedule_after(c + 1);
        tx_anchor = c + 2 + tx_ahead;
        number_anchor_start = c + 2 + tx_ahead;
        number_anchor_slot = tx_slot;
      end
      tx_anchored = 1;
      tx_orbit_slot = 0;
    end
    if (tx_anchored && c + 2 + tx_ahead >= tx_anchor &&
        (c + 2 + tx_ahead - tx_anchor) % SLOT_CYCLES == 0)
      send_slot(c + 2 + tx_ahead);

    // timing receiver
    tmg_bc <= ((c + 1 - bc_phase) % CYCLES_PER_CROSSING == 0);
    tmg_orbit <= (c + 1 == next_orbit);
    if (c + 1 == next_orbit) next_orbit += ORBIT_CYCLES;
    tmg_accept <= ((c + 1 - bc_phase) % CYCLES_PER_CROSSING == 0) &&
        ($urandom_range(999) < accept_per_mille);
    tmg_resync <= (c + 1 == resync_at);

    index = int'((c + 1) % SCHED_DEPTH);
    for (int l = 0; l < NUM_LINKS; l++) begin
      entry = (sched_cycle[index] == c + 1) ? sched[index][l] : {1'b1, LNK_IDLE_WORD};
      lnk_ctrl[l] <= entry[32];
      lnk_data[l*LINK_W+:LINK_W] <= entry[31:0];
    end

    if (c > watchdog_cycles) begin
      $display("ERROR: watchdog, cycle %0d", c);
      $fatal(1, "watchdog");
    end
    cycle <= cycle + 1;
  end

  // HOST TASKS
  bit host_shuffle = 1;
  bit host_aw_hold = 0;         // AW of a host write waits while set

  // A delay of 0 or more cycles sets AW or W apart, in place of the shuffle
  task automatic axil_write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] resp,
                            input bit [3:0] strobe = 4'hF, input int aw_delay = -1,
                            input int w_delay = -1);
    int aw_wait = 0;
    int w_wait = 0;
    if (host_shuffle) begin
      aw_wait = $urandom_range(1);
      w_wait = $urandom_range(1);
    end
    if (aw_delay >= 0) aw_wait = aw_delay;
    if (w_delay >= 0) w_wait = w_delay;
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
  endtask

  // AW and W both presented so that they are sampled in cycle at
  task automatic axil_write_at(input bit [15:0] address, input bit [31:0] data, input longint at,
                               output longint accepted);
    bit [1:0] resp;
    longint aw_cycle;
    longint w_cycle;
    while (cycle < at - 1) @(posedge clk);
    if (cycle != at - 1) fail($sformatf("write planned for cycle %0d is late", at));
    axil_awaddr <= address;
    axil_awvalid <= 1;
    axil_wdata <= data;
    axil_wstrb <= 4'hF;
    axil_wvalid <= 1;
    fork
      begin
        do @(posedge clk); while (axil_awready !== 1'b1);
        aw_cycle = cycle;
        axil_awvalid <= 0;
      end
      begin
        do @(posedge clk); while (axil_wready !== 1'b1);
        w_cycle = cycle;
        axil_wvalid <= 0;
      end
    join
    accepted = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    axil_bready <= 1;
    while (axil_bvalid !== 1'b1) @(posedge clk);
    resp = axil_bresp;
    @(posedge clk);
    axil_bready <= 0;
  endtask

  task automatic axil_read(input bit [15:0] address, output bit [31:0] data,
                           output bit [1:0] resp);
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
  endtask

  function automatic bit [15:0] reg_address(string name, int index = 0, int sub = 0);
    int unsigned offset = amu_regs_offset(name, index, sub);
    if (offset == 32'hFFFF_FFFF) fail($sformatf("register %s not in the header", name));
    return offset[15:0];
  endfunction

  task automatic write_reg(string name, bit [31:0] data, int index = 0, int sub = 0);
    bit [1:0] resp;
    axil_write(reg_address(name, index, sub), data, resp);
  endtask

  task automatic read_reg(string name, output bit [31:0] data, input int index = 0,
                          input int sub = 0);
    bit [1:0] resp;
    axil_read(reg_address(name, index, sub), data, resp);
  endtask

  // Slot phase of the next cycle, as the transmitters see it
  function automatic int phase_now();
    return int'((cycle + 1 - tx_anchor) % SLOT_CYCLES);
  endfunction

  // Waits for a phase at which a short read sees no event step
  task automatic wait_quiet();
    bit busy[SLOT_CYCLES];
    int best = 0;
    int best_length = 0;
    int trailer = tx_window + NUM_ROWS + 2;
    if (!tx_anchored) return;
    foreach (busy[p]) busy[p] = 0;
    // arrival window to tag, trailer checks, frame start and CRC word
    for (int p = tx_window - LNK_SKEW_MAX - 1; p <= tx_window + LNK_DLY + 3; p++)
      busy[(p + SLOT_CYCLES) % SLOT_CYCLES] = 1;
    for (int p = trailer - 1; p <= trailer + LNK_ERR_LAG + 3; p++) busy[p%SLOT_CYCLES] = 1;
    for (int p = trailer + LATENCY_FIXED - OFM_FRAME_WORDS; p <= trailer + LATENCY_FIXED + 2; p++)
      busy[p%SLOT_CYCLES] = 1;
    for (int p = 0; p < SLOT_CYCLES; p++) begin
      int length = 0;
      while (length < SLOT_CYCLES && !busy[(p+length)%SLOT_CYCLES]) length++;
      if (length > best_length) begin
        best_length = length;
        best = p;
      end
    end
    do @(posedge clk); while (phase_now() != best);
  endtask

  // BANK IMAGES

  function automatic amu_bank identity_bank(bit [14:0] config_id, int jet_thr, bit pus_mode);
    amu_bank bank = new();
    bank.set(reg_address("B_CONFIG_ID"), config_id);
    bank.set(reg_address("B_JET_SEED_THR"), jet_thr);
    bank.set(reg_address("B_PUS_MODE"), pus_mode);
    bank.set(reg_address("B_LRJ_SEED_THR"), 0);
    bank.set(reg_address("B_LRJ_THR"), 0);
    for (int r = 0; r < NUM_ROWS; r++) begin
      // the highest segment wins, so segment 7 alone covers every ET
      bank.set(reg_address("B_CAL_SEG", r, 7), amu_regs_cal_seg(0, 256, 0));
      bank.set(reg_address("B_JCAL_SEG0", r, 7), amu_regs_jcal_seg0(0, 1024));
    end
    return bank;
  endfunction

  function automatic void random_ring(amu_bank bank, int r);
    int bp;
    bp = $urandom_range(0, 3);
    for (int s = 0; s < CAL_SEGMENTS; s++) begin
      if ($urandom_range(7) == 0) bank.set(reg_address("B_CAL_SEG", r, s), $urandom);
      else
        bank.set(reg_address("B_CAL_SEG", r, s),
                 amu_regs_cal_seg(bp, $urandom_range(128, 640), $urandom_range(0, 12)));
      bp += $urandom_range(1, 60);
      if (bp > 511) bp = 511;
    end
    for (int w = 0; w < CAL_MASK_WORDS; w++)
      bank.set(reg_address("B_TOWER_MASK", r, w), ($urandom_range(5) == 0) ? 1 << $urandom_range(31) : 0);
    bp = 0;
    for (int s = 0; s < JCAL_SEGMENTS; s++) begin
      bank.set(reg_address("B_JCAL_SEG0", r, s), amu_regs_jcal_seg0(bp, $urandom_range(700, 1500)));
      bank.set(reg_address("B_JCAL_SEG1", r, s), (bp * $urandom_range(8, 12)) / 10 + $urandom_range(3));
      bp += $urandom_range(4, 300);
    end
  endfunction

  function automatic void random_scalars(amu_bank bank);
    bank.set(reg_address("B_CONFIG_ID"), $urandom);
    bank.set(reg_address("B_PUS_MODE"), $urandom_range(1));
    bank.set(reg_address("B_JET_SEED_THR"), $urandom_range(0, 6));
    bank.set(reg_address("B_EG_SEED_THR"), $urandom);
    bank.set(reg_address("B_EG_CLUSTER_THR"), $urandom);
    bank.set(reg_address("B_EG_HAD_MAX"), $urandom);
    bank.set(reg_address("B_SUM_ETA"), $urandom);
    bank.set(reg_address("B_HT_ETA"), $urandom);
    bank.set(reg_address("B_HT_THR"), $urandom);
    random_eg_sum(bank);
    random_lrj_thresholds(bank);
  endfunction

  // CRC of the image in check order
  function automatic bit [31:0] image_crc(amu_bank image);
    int unsigned order[$];
    bit [31:0] crc = 32'h0;
    bank_crc_order(order);
    foreach (order[i]) crc = crc32_word(crc, {32'h0, image.get(order[i])}, 4);
    return crc;
  endfunction

  // Writes the words of the image that differ from the shadow, then BANK_CRC
  task automatic fill_shadow(amu_bank image, input bit read_back = 1);
    int unsigned order[$];
    bit [31:0] data;
    bit [1:0] resp;
    amu_bank shadow;
    int written = 0;
    wait_shadow_writable();
    shadow = model.bank[!model.active];
    bank_crc_order(order);
    foreach (order[i]) begin
      if (image.get(order[i]) == shadow.get(order[i])) continue;
      axil_write(reg_address("BANK_SHADOW") + order[i], image.get(order[i]), resp);
      if (resp != RESP_OKAY) fail($sformatf("shadow write 0x%04h refused", order[i]));
      written++;
    end
    axil_write(reg_address("BANK_CRC"), image_crc(image), resp);
    if (read_back)
      for (int i = 0; i < order.size(); i += (order.size() > 400 ? 7 : 1)) begin
        axil_read(reg_address("BANK_SHADOW") + order[i], data, resp);
        if (data != image.get(order[i]))
          fail($sformatf("shadow 0x%04h reads 0x%08h, written 0x%08h", order[i], data,
                         image.get(order[i])));
      end
    // any read is a barrier for the posted writes
    read_reg("ID", data);
  endtask

  task automatic wait_shadow_writable();
    bit [31:0] status;
    int tries = 0;
    do begin
      read_reg("STATUS", status);
      tries++;
      if (tries > 5000) begin
        fail("shadow never writable");
        return;
      end
    end while (!status[3] || status[5:4] != 0);
  endtask

  task automatic commit(bit [31:0] number);
    write_reg("COMMIT", number);
  endtask

  task automatic wait_commit_done(output int outcome);
    bit [31:0] data;
    int tries = 0;
    do begin
      repeat (20) @(posedge clk);
      read_reg("STATUS", data);
      tries++;
    end while (data[5:4] != COMMIT_IDLE && tries < 2000);
    read_reg("COMMIT_STATUS", data);
    outcome = data[3:0];
  endtask

  task automatic wait_armed();
    bit [31:0] data;
    int tries = 0;
    do begin
      repeat (20) @(posedge clk);
      read_reg("COMMIT_STATUS", data);
      tries++;
    end while (data[3:0] == OUTCOME_CHECKING && tries < 2000);
    if (data[3:0] != OUTCOME_ARMED) fail($sformatf("commit outcome %0d, not armed", data[3:0]));
  endtask

  // RESET AND START

  task automatic reset_dut(int hold = 8);
    if (scenario != "") begin
      fail("resets the block, so it cannot run as a scenario");
      scenario = "";
      finish_test(0);
    end
    accept_per_mille = 0;
    rst_n <= 0;
    jtag_trst_n <= 0;
    repeat (hold) @(posedge clk);
    rst_n <= 1;
    jtag_trst_n <= 1;
    @(posedge clk);
    reset_release = cycle;
  endtask

  task automatic wait_sweep();
    bit [31:0] status;
    read_reg("STATUS", status);
    if (!status[0]) fail("host port ready before the sweep ended");
  endtask

  // First marker, aligned to a crossing strobe, a few crossings from now
  task automatic start_orbit(int delay = 40);
    longint at = cycle + delay;
    at = at - ((at - bc_phase) % CYCLES_PER_CROSSING);
    next_orbit = at;
    traffic_enable = 1;
    accept_per_mille = 20;
    while (cycle <= at) @(posedge clk);
  endtask

  // Marker right after a resync, placed at a slot start of the transmitters
  task automatic restart_orbit(int slots = 2);
    longint at = tx_anchor + ((cycle - tx_anchor) / SLOT_CYCLES + slots) * SLOT_CYCLES - 1;
    next_orbit = at;
    while (cycle <= at) @(posedge clk);
  endtask

  task automatic wait_slots(int slots);
    repeat (slots * SLOT_CYCLES) @(posedge clk);
  endtask

  function automatic void all_links(bit on, int skew = -1);
    for (int l = 0; l < NUM_LINKS; l++) begin
      link_on[l] = on;
      link_skew[l] = (skew < 0) ? $urandom_range(LNK_SKEW_MAX) : skew;
    end
  endfunction

  // Reset, sweep, first bank committed for the first link event
  task automatic bring_up(amu_bank image, int skew = -1);
    all_links(1, skew);
    reset_dut();
    wait_sweep();
    fill_shadow(image);
    commit(tx_base);
    wait_armed();
    start_orbit();
  endtask

  // Reset and sweep, then WINDOW, the first bank and the orbit, with the
  // links as they stand
  task automatic bring_up_window(int window, amu_bank image);
    reset_dut();
    wait_sweep();
    write_reg("LNK_WINDOW", window);
    tx_window = window;
    fill_shadow(image);
    commit(tx_base);
    wait_armed();
    start_orbit();
  endtask

  task automatic finish_test(int min_frames);
    if (scenario != "") begin
      fail("ends the run, so it cannot run as a scenario");
      scenario = "";
    end
    // frames still predicted are left in flight at the end
    if (frames_checked < min_frames)
      fail($sformatf("%0d frames checked, at least %0d expected", frames_checked, min_frames));
    // Some simulators run on past $finish to the end of the time step.
    if (errors == 0) begin
      $display("frames checked %0d, τs listed %0d, large-radius jets listed %0d", frames_checked,
               taus_checked, lrjs_checked);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, %0d frames checked, %0d frames shifted", errors,
               frames_checked, shifted_frames);
      $fatal(1, "test failed");
    end
  endtask

  // TESTS

`include "tb_top_tests.svh"
`include "tb_top_dbg_tests.svh"
`include "tb_top_eg_sum.svh"
`include "tb_top_orbit_tests.svh"
`include "tb_top_frame_tests.svh"
`include "tb_top_cov_tests.svh"
`include "tb_top_plan_tests.svh"
`include "tb_top_cover.svh"
`include "tb_top_dbg_wait_tests.svh"
`include "tb_top_tau_tests.svh"
`include "tb_top_lrj_tests.svh"
`include "tb_top_hole_tests.svh"
`include "tb_top_marker_tests.svh"
`include "tb_top_spy_commit_tests.svh"
`include "tb_top_topn_tests.svh"
`include "amu_ecc_backdoor.svh"
`include "tb_top_ecc_tests.svh"
`include "tb_top_upsets.svh"
`include "tb_top_link_tests.svh"
`include "tb_top_window_tests.svh"

  // SCENARIOS

  localparam integer SUITE_SETTLE_SLOTS =
      (LNK_WINDOW_RESET + NUM_ROWS + 2 + LATENCY_FIXED + OFM_FRAME_WORDS) / SLOT_CYCLES + 2;
  localparam integer SUITE_SCENARIO_CYCLES = 100000;

  bit in_suite = 0;

  // CONFIG_ID only names a bank, so two images that differ in it alone run
  // the same events and need no commit between them
  function automatic bit same_bank(amu_bank a, amu_bank b);
    int unsigned order[$];
    bank_crc_order(order);
    foreach (order[i])
      if (order[i] != reg_address("B_CONFIG_ID") && a.get(order[i]) != b.get(order[i])) return 0;
    return 1;
  endfunction

  task automatic suite_commit(amu_bank image);
    int outcome;
    fill_shadow(image, 0);
    commit(number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4)));
    wait_commit_done(outcome);
    expect_value("outcome of the scenario bank", outcome, OUTCOME_SWITCHED);
  endtask

  // Bring-up of a standalone test, or the bank of a scenario in a suite
  task automatic scenario_start(amu_bank image, int skew = -1);
    if (!in_suite) bring_up(image, skew);
    else if (!same_bank(image, model.bank[model.active])) suite_commit(image);
  endtask

  // A suite waits only until the frames carry the scenario's towers and bank
  task automatic scenario_wait(int slots);
    wait_slots(in_suite ? SUITE_SETTLE_SLOTS : slots);
  endtask

  function automatic bit faults_pending();
    foreach (faults[i]) if (faults[i].slot >= tx_slot) return 1;
    return 0;
  endfunction

  // End of a standalone test, or the return of a scenario to the suite state
  task automatic scenario_end(int min_frames);
    int slots = 0;
    if (dbg_error_count != dbg_errors_seen) begin
      errors += dbg_error_count - dbg_errors_seen;
      dbg_errors_seen = dbg_error_count;
    end
    if (!in_suite) finish_test(min_frames);
    while (faults_pending()) wait_slots(1);
    faults.delete();
    fault_per_mille = 0;
    accept_per_mille = 20;
    host_shuffle = 1;
    clear_grid();
    wait_slots(SUITE_SETTLE_SLOTS);
    while (last_header1[0][NUM_LINKS-1:0] != '0 && slots < LNK_RECOVER_FRAMES + SUITE_SETTLE_SLOTS)
    begin
      wait_slots(1);
      slots++;
    end
    if (last_header1[0][NUM_LINKS-1:0] != '0)
      fail($sformatf("links 0x%09h still masked at the end", last_header1[0][NUM_LINKS-1:0]));
  endtask

  task automatic run_named(string name);
`ifdef SELECTED_TESTS
    // A Verilator build calls only the tests it runs. Every call of a task
    // that waits is copied into the one coroutine, so the tests left out
    // would only add to the C++.
`include "selected_tests.svh"
`else
    if (cov_test(name)) run_cov_test(name);
    else if (eg_sum_test(name)) run_eg_sum_test(name);
    else if (orbit_test(name)) run_orbit_test(name);
    else if (frame_test(name)) run_frame_test(name);
    else if (plan_test(name)) run_plan_test(name);
    else if (dbg_wait_test(name)) run_dbg_wait_test(name);
    else if (tau_test(name)) run_tau_test(name);
    else if (lrj_test(name)) run_lrj_test(name);
    else if (hole_test(name)) run_hole_test(name);
    else if (topn_test(name)) run_topn_test(name);
    else if (ecc_test(name)) run_ecc_test(name);
    else if (link_test(name)) run_link_test(name);
    else if (window_test(name)) run_window_test(name);
    else if (spy_commit_test(name)) run_spy_commit_test(name);
    else if (marker_test(name)) run_marker_test(name);
    else run_test(name);
`endif
  endtask

  // SUITE
  // +test=suite +scenarios=a,b,... brings the block up once and then runs
  // each named test as a scenario, one after the other, on one run of
  // events. A scenario starts and must end in this state:
  // - every link on, locked and unmasked, with its skew of the bring-up
  // - no fault scheduled, accept strobes at 20 per mille
  // - towers cleared, the model in step with the design
  // A scenario sets its own towers and calls scenario_start with its bank,
  // which commits the bank only where it differs from the active one. It
  // never resets or resyncs, and its bank checks are made relative to the
  // bank active when it starts. A scenario that moves the slot phase with
  // an orbit marker leaves the links locked and the transmitters' frame
  // timing as it found them. scenario_end waits out its faults and the
  // recovery of any masked link.
  task automatic run_suite();
    string list;
    string names[$];
    string failed[$];
    int start;
    int errors_before;
    int frames_before;

    if (!$value$plusargs("scenarios=%s", list) || list == "") begin
      fail("suite without +scenarios");
      finish_test(0);
    end
    start = 0;
    for (int i = 0; i <= list.len(); i++)
      if (i == list.len() || list[i] == ",") begin
        if (i > start) names.push_back(list.substr(start, i - 1));
        start = i + 1;
      end

    in_suite = 1;
    clear_grid();
    bring_up(identity_bank(15'h0F00, 1, 0));
    wait_slots(LNK_RECOVER_FRAMES + SUITE_SETTLE_SLOTS);

    foreach (names[i]) begin
      $display("scenario %s, cycle %0d", names[i], cycle);
      errors_before = errors;
      frames_before = frames_checked;
      watchdog_cycles = cycle + SUITE_SCENARIO_CYCLES;
      scenario = names[i];
      run_named(names[i]);
      if (frames_checked - frames_before < SUITE_SETTLE_SLOTS)
        fail($sformatf("%0d frames checked, at least %0d expected", frames_checked - frames_before,
                       SUITE_SETTLE_SLOTS));
      scenario = "";
      if (errors != errors_before) failed.push_back(names[i]);
      $display("scenario %s %s, %0d frames, cycle %0d", names[i],
               (errors == errors_before) ? "passed" : "FAILED", frames_checked - frames_before,
               cycle);
    end

    foreach (failed[i]) $display("ERROR: scenario %s failed", failed[i]);
    finish_test(LNK_RECOVER_FRAMES);
  endtask

  initial begin
    int seed;
    foreach (sched_cycle[i]) sched_cycle[i] = -1;
    all_links(1, 0);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    model.verbose = $test$plusargs("verbose");
    first_error = $test$plusargs("first_error");
    random_start = $test$plusargs("random_start");
    spy_master.random_start = random_start;
    debugger.random_start = random_start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    bc_phase = 3;
    // Both resets fall before the first clock edge, so that they act as
    // asynchronous resets while the clocks are still to come
    #1;
    rst_n = 1'b0;
    jtag_trst_n = 1'b0;
    $display("test %s, NUM_ROWS %0d, SLOT_CYCLES %0d, TOP_N %0d", test_name, NUM_ROWS, SLOT_CYCLES,
             TOP_N);
`ifdef SELECTED_NO_SUITE
    // A Verilator build without a suite run leaves run_suite out, and with
    // it the second inlined copy of run_named.
    run_named(test_name);
`elsif SELECTED_SUITES_ONLY
    // and one that holds suite lines alone leaves out the direct call
    run_suite();
`else
    if (test_name == "suite") run_suite();
    else run_named(test_name);
`endif
  end

endmodule
