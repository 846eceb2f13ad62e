// Slot phase, crossing ID, run and resync from the timing strobes.
module amu_cfg_timing (
    clk_i,
    rst_ni,
    tmg_bc_i,
    tmg_orbit_i,
    tmg_accept_i,
    tmg_resync_i,
    cal_clear_done_i,
    pus_clear_done_i,
    eg_clear_done_i,
    tau_clear_done_i,
    tmg_phase_o,
    tmg_bcid_o,
    tmg_run_o,
    tmg_resync_o,
    sweep_done_o,
    inc_accepts_o,
    inc_resyncs_o,
    inc_orbit_errors_o
);

  `include "amu_defs.vh"

  localparam integer STROBE_W = 12;  // crossing strobes since the last marker

  localparam integer PHASE_END = SLOT_CYCLES - 1;
  localparam integer BCID_LAST_SLOT = ORBIT_CROSSINGS - SLOT_CROSSINGS;
  localparam integer STROBES_BETWEEN = ORBIT_CROSSINGS - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_END[PHASE_W-1:0];
  localparam [BCID_W-1:0] BCID_STEP = SLOT_CROSSINGS[BCID_W-1:0];
  localparam [BCID_W-1:0] BCID_WRAP = BCID_LAST_SLOT[BCID_W-1:0];
  localparam [STROBE_W-1:0] STROBES_EXPECTED = STROBES_BETWEEN[STROBE_W-1:0];
  localparam [STROBE_W-1:0] STROBES_MAX = {STROBE_W{1'b1}};

  input wire clk_i;
  input wire rst_ni;
  input wire tmg_bc_i;
  input wire tmg_orbit_i;
  input wire tmg_accept_i;
  input wire tmg_resync_i;
  input wire cal_clear_done_i;
  input wire pus_clear_done_i;
  input wire eg_clear_done_i;
  input wire tau_clear_done_i;
  output wire [PHASE_W-1:0] tmg_phase_o;
  output wire [BCID_W-1:0] tmg_bcid_o;
  output wire tmg_run_o;
  output wire tmg_resync_o;
  output wire sweep_done_o;
  output wire inc_accepts_o;
  output wire inc_resyncs_o;
  output wire inc_orbit_errors_o;

  // SWEEP DONE
  reg sweep_done_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else if (cal_clear_done_i && pus_clear_done_i && eg_clear_done_i
        && tau_clear_done_i) begin
      sweep_done_q <= 1'b1;
    end
  end

  // SLOT PHASE AND CROSSING ID
  reg  [PHASE_W-1:0] phase_q;
  reg  [ BCID_W-1:0] bcid_q;
  wire               slot_end = phase_q == PHASE_LAST;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {PHASE_W{1'b0}};
      bcid_q  <= {BCID_W{1'b0}};
    end else if (tmg_orbit_i) begin
      phase_q <= {PHASE_W{1'b0}};
      bcid_q  <= {BCID_W{1'b0}};
    end else if (slot_end) begin
      phase_q <= {PHASE_W{1'b0}};
      bcid_q  <= (bcid_q >= BCID_WRAP) ? bcid_q - BCID_WRAP : bcid_q + BCID_STEP;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // RUN AND RESYNC
  // A marker sampled with the resync strobe is not the next marker, so the
  // run restarts only at a later one.
  reg run_q;
  reg resync_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      resync_q <= 1'b0;
    end else begin
      resync_q <= tmg_resync_i;
      if (tmg_resync_i) begin
        run_q <= 1'b0;
      end else if (tmg_orbit_i && sweep_done_q) begin
        run_q <= 1'b1;
      end
    end
  end

  // ORBIT CHECK
  reg  [STROBE_W-1:0] strobes_q;
  reg                 first_q;  // next marker is the first after the sweep or a resync
  reg                 orbit_error_q;
  wire                marker_bad = ~tmg_bc_i | (strobes_q != STROBES_EXPECTED);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobes_q     <= {STROBE_W{1'b0}};
      first_q       <= 1'b1;
      orbit_error_q <= 1'b0;
    end else begin
      orbit_error_q <= tmg_orbit_i & sweep_done_q & ~first_q & marker_bad;
      if (tmg_orbit_i) begin
        strobes_q <= {STROBE_W{1'b0}};
      end else if (tmg_bc_i && (strobes_q != STROBES_MAX)) begin
        strobes_q <= strobes_q + 1'b1;
      end
      if (tmg_resync_i) begin
        first_q <= 1'b1;
      end else if (tmg_orbit_i && sweep_done_q) begin
        first_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign tmg_phase_o        = phase_q;
  assign tmg_bcid_o         = bcid_q;
  assign tmg_run_o          = run_q;
  assign tmg_resync_o       = resync_q;
  assign sweep_done_o       = sweep_done_q;
  assign inc_accepts_o      = tmg_accept_i;
  assign inc_resyncs_o      = tmg_resync_i;
  assign inc_orbit_errors_o = orbit_error_q;

endmodule
