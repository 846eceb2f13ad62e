// IEEE 1149.1 TAP controller with the instruction, IDCODE and BYPASS registers.
module amu_dbg_tap (
    tck_i,
    trst_ni,
    tms_i,
    tdi_i,
    tdo_o,
    tdo_oe_o,
    capture_dr_o,
    shift_dr_o,
    update_dr_o,
    access_sel_o,
    status_sel_o,
    access_tdo_i,
    status_tdo_i
);

  `include "amu_defs.vh"

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] TEST_LOGIC_RESET = 4'd0;
  localparam [STATE_W-1:0] RUN_TEST_IDLE = 4'd1;
  localparam [STATE_W-1:0] SELECT_DR = 4'd2;
  localparam [STATE_W-1:0] CAPTURE_DR = 4'd3;
  localparam [STATE_W-1:0] SHIFT_DR = 4'd4;
  localparam [STATE_W-1:0] EXIT1_DR = 4'd5;
  localparam [STATE_W-1:0] PAUSE_DR = 4'd6;
  localparam [STATE_W-1:0] EXIT2_DR = 4'd7;
  localparam [STATE_W-1:0] UPDATE_DR = 4'd8;
  localparam [STATE_W-1:0] SELECT_IR = 4'd9;
  localparam [STATE_W-1:0] CAPTURE_IR = 4'd10;
  localparam [STATE_W-1:0] SHIFT_IR = 4'd11;
  localparam [STATE_W-1:0] EXIT1_IR = 4'd12;
  localparam [STATE_W-1:0] PAUSE_IR = 4'd13;
  localparam [STATE_W-1:0] EXIT2_IR = 4'd14;
  localparam [STATE_W-1:0] UPDATE_IR = 4'd15;

  localparam integer IDCODE_W = 32;

  input wire tck_i;
  input wire trst_ni;
  input wire tms_i;
  input wire tdi_i;
  output wire tdo_o;
  output wire tdo_oe_o;
  output wire capture_dr_o;
  output wire shift_dr_o;
  output wire update_dr_o;
  output wire access_sel_o;
  output wire status_sel_o;
  input wire access_tdo_i;
  input wire status_tdo_i;

  // CONTROLLER
  reg [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;

  always @(*) begin
    case (state_q)
      TEST_LOGIC_RESET: state_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_d = tms_i ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms_i ? UPDATE_IR : SHIFT_IR;
      default:          state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // INSTRUCTION REGISTER
  reg [DBG_IR_W-1:0] ir_shift_q;
  reg [DBG_IR_W-1:0] ir_q;

  always @(posedge tck_i) begin
    if (state_q == CAPTURE_IR) begin
      ir_shift_q <= DBG_IR_CAPTURE;
    end else if (state_q == SHIFT_IR) begin
      ir_shift_q <= {tdi_i, ir_shift_q[DBG_IR_W-1:1]};
    end
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_q <= DBG_IR_IDCODE;
    end else if (state_d == TEST_LOGIC_RESET) begin
      ir_q <= DBG_IR_IDCODE;
    end else if (state_q == UPDATE_IR) begin
      ir_q <= ir_shift_q;
    end
  end

  wire                access_sel = ir_q == DBG_IR_ACCESS;
  wire                status_sel = ir_q == DBG_IR_STATUS;
  wire                idcode_sel = ir_q == DBG_IR_IDCODE;

  // IDCODE AND BYPASS
  reg  [IDCODE_W-1:0] idcode_q;
  reg                 bypass_q;

  always @(posedge tck_i) begin
    if (state_q == CAPTURE_DR) begin
      idcode_q <= DBG_IDCODE;
      bypass_q <= 1'b0;
    end else if (state_q == SHIFT_DR) begin
      idcode_q <= {tdi_i, idcode_q[IDCODE_W-1:1]};
      bypass_q <= tdi_i;
    end
  end

  // TDO ON THE FALLING EDGE
  reg tdo_q;
  reg tdo_oe_q;

  wire dr_tdo = access_sel ? access_tdo_i :
                status_sel ? status_tdo_i :
                idcode_sel ? idcode_q[0] : bypass_q;

  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else begin
      tdo_oe_q <= (state_q == SHIFT_IR) | (state_q == SHIFT_DR);
      if (state_q == SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (state_q == SHIFT_DR) begin
        tdo_q <= dr_tdo;
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  assign tdo_o        = tdo_q;
  assign tdo_oe_o     = tdo_oe_q;
  assign capture_dr_o = state_q == CAPTURE_DR;
  assign shift_dr_o   = state_q == SHIFT_DR;
  assign update_dr_o  = state_q == UPDATE_DR;
  assign access_sel_o = access_sel;
  assign status_sel_o = status_sel;

endmodule
