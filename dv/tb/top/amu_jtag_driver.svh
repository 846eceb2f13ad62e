typedef enum int {
  TAP_RESET,
  TAP_IDLE,
  TAP_SELECT_DR,
  TAP_CAPTURE_DR,
  TAP_SHIFT_DR,
  TAP_EXIT1_DR,
  TAP_PAUSE_DR,
  TAP_EXIT2_DR,
  TAP_UPDATE_DR,
  TAP_SELECT_IR,
  TAP_CAPTURE_IR,
  TAP_SHIFT_IR,
  TAP_EXIT1_IR,
  TAP_PAUSE_IR,
  TAP_EXIT2_IR,
  TAP_UPDATE_IR
} tap_state_e;

// IEEE 1149.1 state diagram
function automatic tap_state_e tap_next(tap_state_e state, bit tms);
  case (state)
    TAP_RESET: return tms ? TAP_RESET : TAP_IDLE;
    TAP_IDLE: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_DR: return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
    TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_SHIFT_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_EXIT1_DR: return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
    TAP_PAUSE_DR: return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
    TAP_EXIT2_DR: return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
    TAP_UPDATE_DR: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_IR: return tms ? TAP_RESET : TAP_CAPTURE_IR;
    TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_SHIFT_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_EXIT1_IR: return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
    TAP_PAUSE_IR: return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
    TAP_EXIT2_IR: return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
    TAP_UPDATE_IR: return tms ? TAP_SELECT_DR : TAP_IDLE;
    default: return TAP_RESET;
  endcase
endfunction

localparam integer JTAG_MAX_BITS = 128;

typedef bit [JTAG_MAX_BITS-1:0] jtag_bits_t;

// Debugger on the TAP pins. TCK idles low, TMS and TDI change on its falling
// edge, and TDO is taken just before its rising edge.
class amu_jtag_driver;
  virtual amu_jtag_if vif;

  // The bench core clock has a 4 ns period where the chip has 2.5 ns, so TCK
  // is slowed by the same factor to keep the chip's clock ratio.
  real time_scale = 4.0 / 2.5;
  real half_ns;
  int stop_per_mille = 0;       // TCK stopped before a scan
  int stop_max_ns = 3000;
  int mid_stop_per_mille = 0;   // TCK stopped inside a shift
  tap_state_e state = TAP_RESET;
  bit state_known = 0;
  bit check_oe = 1;
  bit random_start = 0;         // TDO checked from the first falling edge
  bit tck_fell = 1'b0;

  function new(virtual amu_jtag_if vif);
    this.vif = vif;
    set_mhz(50.0);
  endfunction

  function void set_mhz(real mhz);
    half_ns = time_scale * 500.0 / mhz;
  endfunction

  // Random start, so that TCK has no fixed phase to the core clock
  task start_phase();
    #(real'($urandom_range(0, 3999)) / 1000.0);
    if (stop_per_mille > 0 && $urandom_range(999) < stop_per_mille)
      #(real'($urandom_range(0, stop_max_ns)));
  endtask

  // One TCK period. TDO and its enable are taken before the rising edge.
  task clock(bit tms, bit tdi, output bit tdo);
    logic sampled;
    logic enabled;
    vif.tms = tms;
    vif.tdi = tdi;
    #(half_ns);
    if (vif.trst_n !== 1'b1) state = TAP_RESET;
    sampled = vif.tdo;
    enabled = vif.tdo_oe;
    if (state_known && check_oe && (tck_fell || !random_start)) begin
      bit shifting = (state == TAP_SHIFT_DR || state == TAP_SHIFT_IR);
      if (enabled !== shifting)
        dbg_fail($sformatf("jtag: TDO enable %b in state %s", enabled, state.name()));
      if (shifting && sampled !== 1'b0 && sampled !== 1'b1)
        dbg_fail($sformatf("jtag: TDO %b while shifting", sampled));
    end
    tdo = (sampled === 1'b1);
    vif.tck = 1'b1;
    if (vif.trst_n === 1'b1) state = tap_next(state, tms);
    #(half_ns);
    vif.tck = 1'b0;
    tck_fell = 1'b1;
  endtask

  task move(bit tms);
    bit tdo;
    clock(tms, 1'b0, tdo);
  endtask

  task trst(real low_ns = 40.0);
    vif.trst_n = 1'b0;
    state = TAP_RESET;
    state_known = 1;
    #(low_ns);
    vif.trst_n = 1'b1;
  endtask

  // TRST, the two edges that release it with TMS high, and Run-Test/Idle at
  // the next edge, the first at which the controller can leave Test-Logic-Reset
  task trst_to_idle(real low_ns = 40.0);
    trst(low_ns);
    repeat (2) move(1'b1);
    move(1'b0);
  endtask

  // Five TMS ones reach Test-Logic-Reset from any state
  task reset_tms();
    start_phase();
    repeat (5) move(1'b1);
    state = TAP_RESET;
    state_known = 1;
    move(1'b0);
  endtask

  task idle(int clocks);
    repeat (clocks) move(1'b0);
  endtask

  // Shift length bits LSB first from Run-Test/Idle, back to Run-Test/Idle
  task scan(bit ir, jtag_bits_t value, int length, output jtag_bits_t captured);
    bit tdo;
    if (state != TAP_IDLE) dbg_fail($sformatf("jtag: scan from state %s", state.name()));
    captured = '0;
    move(1'b1);
    if (ir) move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < length; i++) begin
      if (mid_stop_per_mille > 0 && i > 0 && $urandom_range(999) < mid_stop_per_mille)
        #(real'($urandom_range(0, stop_max_ns)));
      clock(i == length - 1, value[i], tdo);
      captured[i] = tdo;
    end
    move(1'b1);
    move(1'b0);
  endtask

  // A DR shift of the given number of bits left by a TMS reset, which passes
  // Update-DR on its way
  task shift_then_reset(jtag_bits_t value, int shifts);
    bit tdo;
    start_phase();
    move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < shifts - 1; i++) clock(1'b0, value[i], tdo);
    clock(1'b1, value[shifts-1], tdo);
    repeat (4) move(1'b1);
    move(1'b0);
  endtask

  task scan_ir(jtag_bits_t value, int length, output jtag_bits_t captured);
    start_phase();
    scan(1'b1, value, length, captured);
  endtask

  task scan_dr(jtag_bits_t value, int length, output jtag_bits_t captured);
    start_phase();
    scan(1'b0, value, length, captured);
  endtask
endclass
