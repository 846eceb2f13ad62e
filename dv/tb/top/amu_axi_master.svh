localparam [1:0] AXI_OKAY = 2'b00;
localparam [1:0] AXI_SLVERR = 2'b10;

class amu_axi_burst;
  bit write;
  bit [3:0] id;
  bit [19:0] address;
  int length;                   // beats, awlen or arlen plus one
  bit [63:0] data[$];
  bit [1:0] resp[$];
  bit last_seen[$];
  int beats_given = 0;          // W beats taken by the slave
  bit address_taken = 0;
  bit done = 0;
  longint ar_cycle = -1;        // AR raised at this cycle, with no random wait
  longint ar_seen_cycle = -1;   // first edge with this AR valid
  longint issued_cycle;
  longint done_cycle;
endclass

// AXI4 master of the spy port with random valid and ready timing, and the
// burst checks of every response it receives
class amu_axi_master;
  virtual amu_spy_if vif;

  int ar_delay_max = 3;
  int aw_delay_max = 3;
  int w_gap_per_mille = 300;
  int rready_per_mille = 600;
  int bready_delay_max = 4;
  longint cycle = 0;
  bit random_start = 0;         // reset values checked from the second edge

  // random waits before the next AR, AW and bready
  int ar_wait = -1;
  int aw_wait = -1;
  int b_wait = -1;

  amu_axi_burst reads[$];       // address taken, response open
  amu_axi_burst writes[$];
  amu_axi_burst ar_queue[$];    // waiting for AR
  amu_axi_burst aw_queue[$];
  amu_axi_burst w_queue[$];

  // response channel hold checks
  bit r_held = 0;
  bit [3:0] held_rid;
  bit [63:0] held_rdata;
  bit [1:0] held_rresp;
  bit held_rlast;
  bit b_held = 0;
  bit [3:0] held_bid;
  bit [1:0] held_bresp;

  function new(virtual amu_spy_if vif);
    this.vif = vif;
  endfunction

  // Dropped at a core reset, with every burst in progress
  function void reset();
    foreach (reads[i]) reads[i].done = 1;
    foreach (writes[i]) writes[i].done = 1;
    foreach (ar_queue[i]) ar_queue[i].done = 1;
    foreach (aw_queue[i]) aw_queue[i].done = 1;
    reads.delete();
    writes.delete();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    r_held = 0;
    b_held = 0;
    // A burst queued after the reset draws its own wait
    ar_wait = -1;
    aw_wait = -1;
    b_wait = -1;
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.wlast <= 1'b0;
    vif.rready <= 1'b0;
    vif.bready <= 1'b0;
  endfunction

  function amu_axi_burst read_start(bit [3:0] id, bit [19:0] address, int length);
    amu_axi_burst burst = new();
    burst.write = 0;
    burst.id = id;
    burst.address = address;
    burst.length = length;
    burst.issued_cycle = cycle;
    ar_queue.push_back(burst);
    return burst;
  endfunction

  function amu_axi_burst read_start_at(bit [3:0] id, bit [19:0] address, int length,
                                      longint at);
    amu_axi_burst burst = read_start(id, address, length);
    burst.ar_cycle = at;
    return burst;
  endfunction

  function amu_axi_burst write_start(bit [3:0] id, bit [19:0] address, bit [63:0] data[$]);
    amu_axi_burst burst = new();
    burst.write = 1;
    burst.id = id;
    burst.address = address;
    burst.length = data.size();
    burst.data = data;
    burst.issued_cycle = cycle;
    aw_queue.push_back(burst);
    w_queue.push_back(burst);
    return burst;
  endfunction

  task wait_done(amu_axi_burst burst, int timeout = 20000);
    int waited = 0;
    while (!burst.done && waited < timeout) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!burst.done)
      dbg_fail($sformatf("axi: %s burst ID %0d at 0x%05h without a response after %0d cycles",
                         burst.write ? "write" : "read", burst.id, burst.address, timeout));
  endtask

  task read(bit [3:0] id, bit [19:0] address, int length, output amu_axi_burst burst);
    burst = read_start(id, address, length);
    wait_done(burst);
  endtask

  task write(bit [3:0] id, bit [19:0] address, bit [63:0] data[$], output amu_axi_burst burst);
    burst = write_start(id, address, data);
    wait_done(burst);
  endtask

  // CYCLE STEP
  // Called once per rising edge of clk, before any other process of the bench
  // drives the port: samples the handshakes of this edge, checks them and
  // plans the next cycle.
  function void step();
    cycle++;
    if (vif.rst_n !== 1'b1) begin
      if (reads.size() + writes.size() + ar_queue.size() + aw_queue.size() > 0) reset();
      if ((!random_start || cycle > 1) &&
          (vif.arready !== 1'b0 || vif.awready !== 1'b0 || vif.wready !== 1'b0 ||
           vif.rvalid !== 1'b0 || vif.bvalid !== 1'b0))
        dbg_fail($sformatf("axi: ready or valid during core reset (ar %b aw %b w %b r %b b %b)",
                           vif.arready, vif.awready, vif.wready, vif.rvalid, vif.bvalid));
      return;
    end
    sample_read();
    sample_write();
    drive();
  endfunction

  function void sample_read();
    amu_axi_burst burst;
    int index;
    if (vif.arvalid === 1'b1 && ar_queue.size() > 0 && ar_queue[0].ar_seen_cycle < 0)
      ar_queue[0].ar_seen_cycle = cycle;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      burst = ar_queue.pop_front();
      burst.address_taken = 1;
      reads.push_back(burst);
      ar_wait = -1;
    end

    if (r_held && vif.rvalid !== 1'b1) dbg_fail("axi: rvalid dropped without rready");
    if (r_held && vif.rvalid === 1'b1 &&
        (vif.rid !== held_rid || vif.rdata !== held_rdata || vif.rresp !== held_rresp ||
         vif.rlast !== held_rlast))
      dbg_fail("axi: R payload changed while waiting for rready");
    r_held = 0;
    if (vif.rvalid === 1'b1 && vif.rready !== 1'b1) begin
      r_held = 1;
      held_rid = vif.rid;
      held_rdata = vif.rdata;
      held_rresp = vif.rresp;
      held_rlast = vif.rlast;
    end

    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      index = -1;
      foreach (reads[i])
        if (index < 0 && reads[i].id == vif.rid) index = i;
      if (index < 0) begin
        dbg_fail($sformatf("axi: R beat with ID %0d and no read open", vif.rid));
        return;
      end
      burst = reads[index];
      burst.data.push_back(vif.rdata);
      burst.resp.push_back(vif.rresp);
      burst.last_seen.push_back(vif.rlast);
      if (burst.data.size() == burst.length) begin
        if (vif.rlast !== 1'b1)
          dbg_fail($sformatf("axi: read ID %0d beat %0d of %0d without rlast", burst.id,
                             burst.data.size(), burst.length));
        burst.done = 1;
        burst.done_cycle = cycle;
        reads.delete(index);
      end else if (vif.rlast === 1'b1) begin
        dbg_fail($sformatf("axi: read ID %0d rlast on beat %0d of %0d", burst.id,
                           burst.data.size(), burst.length));
        burst.done = 1;
        burst.done_cycle = cycle;
        reads.delete(index);
      end
    end
  endfunction

  function void sample_write();
    amu_axi_burst burst;
    int index;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      burst = aw_queue.pop_front();
      burst.address_taken = 1;
      writes.push_back(burst);
      aw_wait = -1;
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      burst = w_queue[0];
      burst.beats_given++;
      if (burst.beats_given == burst.length) void'(w_queue.pop_front());
    end

    if (b_held && vif.bvalid !== 1'b1) dbg_fail("axi: bvalid dropped without bready");
    if (b_held && vif.bvalid === 1'b1 && (vif.bid !== held_bid || vif.bresp !== held_bresp))
      dbg_fail("axi: B payload changed while waiting for bready");
    b_held = 0;
    if (vif.bvalid === 1'b1 && vif.bready !== 1'b1) begin
      b_held = 1;
      held_bid = vif.bid;
      held_bresp = vif.bresp;
    end

    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      index = -1;
      foreach (writes[i])
        if (index < 0 && writes[i].id == vif.bid) index = i;
      b_wait = -1;
      if (index < 0) begin
        dbg_fail($sformatf("axi: B with ID %0d and no write open", vif.bid));
        return;
      end
      burst = writes[index];
      if (burst.beats_given != burst.length)
        dbg_fail($sformatf("axi: write ID %0d answered after %0d of %0d data beats", burst.id,
                           burst.beats_given, burst.length));
      burst.resp.push_back(vif.bresp);
      burst.done = 1;
      burst.done_cycle = cycle;
      writes.delete(index);
    end
  endfunction

  // Valids and readies for the next edge
  function void drive();
    amu_axi_burst burst;

    // AR
    if (vif.arvalid === 1'b1 && vif.arready !== 1'b1) begin
      // held until taken
    end else if (ar_queue.size() > 0) begin
      burst = ar_queue[0];
      if (burst.ar_cycle >= 0) ar_wait = (cycle < burst.ar_cycle) ? 1 : 0;
      else if (ar_wait < 0) ar_wait = $urandom_range(0, ar_delay_max);
      if (ar_wait == 0) begin
        vif.arid <= burst.id;
        vif.araddr <= burst.address;
        vif.arlen <= 8'(burst.length - 1);
        vif.arvalid <= 1'b1;
      end else begin
        ar_wait--;
        vif.arvalid <= 1'b0;
      end
    end else begin
      vif.arvalid <= 1'b0;
    end

    // AW
    if (vif.awvalid === 1'b1 && vif.awready !== 1'b1) begin
    end else if (aw_queue.size() > 0) begin
      if (aw_wait < 0) aw_wait = $urandom_range(0, aw_delay_max);
      if (aw_wait == 0) begin
        burst = aw_queue[0];
        vif.awid <= burst.id;
        vif.awaddr <= burst.address;
        vif.awlen <= 8'(burst.length - 1);
        vif.awvalid <= 1'b1;
      end else begin
        aw_wait--;
        vif.awvalid <= 1'b0;
      end
    end else begin
      vif.awvalid <= 1'b0;
    end

    // W, in the order of the write bursts, before or after their AW
    if (vif.wvalid === 1'b1 && vif.wready !== 1'b1) begin
    end else if (w_queue.size() > 0 && $urandom_range(999) >= w_gap_per_mille) begin
      burst = w_queue[0];
      vif.wdata <= burst.data[burst.beats_given];
      vif.wstrb <= '1;
      vif.wlast <= (burst.beats_given == burst.length - 1);
      vif.wvalid <= 1'b1;
    end else begin
      vif.wvalid <= 1'b0;
      vif.wlast <= 1'b0;
    end

    // R and B readies
    vif.rready <= ($urandom_range(999) < rready_per_mille);
    if (b_wait < 0) b_wait = $urandom_range(0, bready_delay_max);
    if (b_wait > 0) b_wait--;
    vif.bready <= (b_wait == 0);
  endfunction
endclass
