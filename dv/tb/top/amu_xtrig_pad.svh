typedef enum int {
  PAD_WIRE_OR,
  PAD_FOUR_PHASE
} pad_mode_e;

// Remote side of one cross-trigger port. It counts the requests the chip
// sends, acknowledges them in four-phase mode after a chosen delay, and
// sends requests of its own.
class amu_xtrig_pad;
  virtual amu_xtrig_if vif;
  int port;
  pad_mode_e mode = PAD_FOUR_PHASE;
  int ack_min_ns = 5;
  int ack_max_ns = 60;
  int pulse_ns = 40;            // remote pulse in wire-OR mode
  int timeout_ns = 200000;
  bit watching = 0;

  int received = 0;             // requests from the chip
  int sent = 0;                 // requests to the chip, acknowledged
  realtime received_at[$];

  function new(virtual amu_xtrig_if vif, int port);
    this.vif = vif;
    this.port = port;
  endfunction

  function void set_mode(pad_mode_e mode);
    this.mode = mode;
    vif.wired[port] = (mode == PAD_WIRE_OR);
    vif.remote_req[port] = 1'b0;
    vif.remote_ack[port] = 1'b0;
  endfunction

  function void clear_counts();
    received = 0;
    sent = 0;
    received_at.delete();
  endfunction

  task delay_ack();
    #(real'($urandom_range(ack_min_ns, ack_max_ns)));
  endtask

  // Chip requests, forever
  task watch();
    watching = 1;
    forever begin
      wait (vif.req_o[port] === 1'b0);
      wait (vif.req_o[port] === 1'b1);
      received++;
      received_at.push_back($realtime);
      if (mode == PAD_FOUR_PHASE) begin
        if (vif.remote_ack[port])
          dbg_fail($sformatf("xtrig %0d: request raised before acknowledge fell", port));
        delay_ack();
        if (vif.req_o[port] !== 1'b1)
          dbg_fail($sformatf("xtrig %0d: request withdrawn before its acknowledge", port));
        vif.remote_ack[port] = 1'b1;
        wait (vif.req_o[port] !== 1'b1);
        delay_ack();
        vif.remote_ack[port] = 1'b0;
      end
    end
  endtask

  // One request to the chip. A four-phase request waits for the chip's
  // acknowledge to rise and fall.
  task send();
    if (mode == PAD_WIRE_OR) begin
      vif.remote_req[port] = 1'b1;
      #(real'(pulse_ns));
      vif.remote_req[port] = 1'b0;
      sent++;
      return;
    end
    if (vif.ack_o[port] !== 1'b0)
      dbg_fail($sformatf("xtrig %0d: acknowledge high before a request", port));
    vif.remote_req[port] = 1'b1;
    wait_level(1'b1);
    delay_ack();
    if (vif.ack_o[port] !== 1'b1)
      dbg_fail($sformatf("xtrig %0d: acknowledge fell while the request was high", port));
    vif.remote_req[port] = 1'b0;
    wait_level(1'b0);
    sent++;
  endtask

  task wait_level(bit level);
    // the inner fork keeps disable fork away from the caller's own processes
    fork
      begin
        fork
          wait (vif.ack_o[port] === level);
          #(real'(timeout_ns));
        join_any
        disable fork;
      end
    join
    if (vif.ack_o[port] !== level)
      dbg_fail($sformatf("xtrig %0d: acknowledge not %0d after %0d ns", port, level, timeout_ns));
  endtask
endclass
