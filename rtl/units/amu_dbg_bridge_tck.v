// JTAG bridge, TCK side: the access and status data registers and the request level.
module amu_dbg_bridge_tck (
    tck_i,
    trst_ni,
    tdi_i,
    capture_dr_i,
    shift_dr_i,
    update_dr_i,
    access_sel_i,
    status_sel_i,
    access_tdo_o,
    status_tdo_o,
    disable_i,
    core_up_i,
    ack_i,
    req_o,
    req_write_o,
    req_addr_o,
    req_wdata_o,
    resp_code_i,
    resp_data_i
);

  `include "amu_defs.vh"

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] IDLE = 2'd0;
  localparam [STATE_W-1:0] WAIT = 2'd1;  // previous handshake still open
  localparam [STATE_W-1:0] REQUEST = 2'd2;

  localparam integer OP_MSB = DBG_OP_LSB + DBG_OP_W - 1;
  localparam integer ADDR_MSB = DBG_ADDR_LSB + DBG_ADDR_W - 1;
  localparam integer DATA_MSB = DBG_DATA_LSB + DBG_DATA_W - 1;

  input wire tck_i;
  input wire trst_ni;
  input wire tdi_i;
  input wire capture_dr_i;
  input wire shift_dr_i;
  input wire update_dr_i;
  input wire access_sel_i;
  input wire status_sel_i;
  output wire access_tdo_o;
  output wire status_tdo_o;
  input wire disable_i;
  input wire core_up_i;
  input wire ack_i;
  output wire req_o;
  output wire req_write_o;
  output wire [DBG_ADDR_W-1:0] req_addr_o;
  output wire [DBG_DATA_W-1:0] req_wdata_o;
  input wire [DBG_STATUS_W-1:0] resp_code_i;
  input wire [DBG_DATA_W-1:0] resp_data_i;

  reg  [     STATE_W-1:0] state_q;
  reg  [DBG_STATUS_W-1:0] status_q;
  reg  [  DBG_ADDR_W-1:0] addr_q;
  reg  [  DBG_DATA_W-1:0] data_q;
  reg                     req_q;

  wire                    busy = state_q != IDLE;
  wire [DBG_STATUS_W-1:0] status_now = busy ? DBG_ST_BUSY : status_q;
  wire [  DBG_DATA_W-1:0] captured_data = status_q == DBG_ST_DONE ? data_q : {DBG_DATA_W{1'b0}};

  // DATA REGISTERS
  reg  [DBG_ACCESS_W-1:0] access_shift_q;
  reg  [DBG_STATUS_W-1:0] status_shift_q;
  reg                     captured_busy_q;

  always @(posedge tck_i) begin
    if (access_sel_i & capture_dr_i) begin
      access_shift_q <= {status_now, captured_data, addr_q, {DBG_OP_W{1'b0}}};
    end else if (access_sel_i & shift_dr_i) begin
      access_shift_q <= {tdi_i, access_shift_q[DBG_ACCESS_W-1:1]};
    end
    if (status_sel_i & capture_dr_i) begin
      status_shift_q <= status_now;
    end else if (status_sel_i & shift_dr_i) begin
      status_shift_q <= {tdi_i, status_shift_q[DBG_STATUS_W-1:1]};
    end
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      captured_busy_q <= 1'b0;
    end else if (access_sel_i & capture_dr_i) begin
      captured_busy_q <= busy;
    end
  end

  assign access_tdo_o = access_shift_q[0];
  assign status_tdo_o = status_shift_q[0];

  // REQUEST PAYLOAD
  // The payload follows the shift register while the bridge is idle and
  // freezes when an access is taken. It has then held its value since the
  // Exit edge before Update-DR, one TCK cycle ahead of the request level.
  wire [  DBG_OP_W-1:0] shift_op = access_shift_q[OP_MSB:DBG_OP_LSB];
  wire [DBG_ADDR_W-1:0] shift_addr = access_shift_q[ADDR_MSB:DBG_ADDR_LSB];
  wire [DBG_DATA_W-1:0] shift_data = access_shift_q[DATA_MSB:DBG_DATA_LSB];

  reg                   req_write_q;
  reg  [DBG_ADDR_W-1:0] req_addr_q;
  reg  [DBG_DATA_W-1:0] req_wdata_q;

  always @(posedge tck_i) begin
    if (~busy & access_sel_i & ~shift_dr_i) begin
      req_write_q <= shift_op == DBG_OP_WRITE;
      req_addr_q  <= shift_addr;
      req_wdata_q <= shift_data;
    end
  end

  // ACCESS STATE
  wire take = access_sel_i & update_dr_i & ~captured_busy_q &
              ((shift_op == DBG_OP_READ) | (shift_op == DBG_OP_WRITE));

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q  <= IDLE;
      status_q <= DBG_ST_DONE;
      addr_q   <= {DBG_ADDR_W{1'b0}};
      data_q   <= {DBG_DATA_W{1'b0}};
      req_q    <= 1'b0;
    end else begin
      case (state_q)
        IDLE: begin
          if (take) begin
            addr_q <= shift_addr;
            data_q <= {DBG_DATA_W{1'b0}};
            if (disable_i) begin
              status_q <= DBG_ST_DISABLED;
            end else if (!core_up_i) begin
              status_q <= DBG_ST_FAILED;
            end else if (ack_i) begin
              state_q <= WAIT;
            end else begin
              state_q <= REQUEST;
              req_q   <= 1'b1;
            end
          end
        end
        WAIT: begin
          if (disable_i) begin
            state_q  <= IDLE;
            status_q <= DBG_ST_DISABLED;
          end else if (!core_up_i) begin
            state_q  <= IDLE;
            status_q <= DBG_ST_FAILED;
          end else if (!ack_i) begin
            state_q <= REQUEST;
            req_q   <= 1'b1;
          end
        end
        default: begin
          // An answer already on its way wins over a core reset seen at
          // the same edge, because the answer registers are not reset.
          if (ack_i) begin
            state_q  <= IDLE;
            status_q <= resp_code_i;
            data_q   <= resp_data_i;
            req_q    <= 1'b0;
          end else if (!core_up_i) begin
            state_q  <= IDLE;
            status_q <= DBG_ST_FAILED;
            req_q    <= 1'b0;
          end
        end
      endcase
    end
  end

  assign req_o       = req_q;
  assign req_write_o = req_write_q;
  assign req_addr_o  = req_addr_q;
  assign req_wdata_o = req_wdata_q;

endmodule
