// TAP pins as the debugger sees them
interface amu_jtag_if;
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_oe;
endinterface

// AXI4 spy port, master side
interface amu_spy_if #(
    parameter integer ID_W = 4,
    parameter integer ADDR_W = 20,
    parameter integer DATA_W = 64
) (
    input logic clk,
    input logic rst_n
);
  logic [ID_W-1:0] awid = '0;
  logic [ADDR_W-1:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = 3'd3;
  logic [1:0] awburst = 2'b01;
  logic awvalid = 1'b0;
  logic awready;
  logic [DATA_W-1:0] wdata = '0;
  logic [DATA_W/8-1:0] wstrb = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [ID_W-1:0] arid = '0;
  logic [ADDR_W-1:0] araddr = '0;
  logic [7:0] arlen = '0;
  logic [2:0] arsize = 3'd3;
  logic [1:0] arburst = 2'b01;
  logic arvalid = 1'b0;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;
endinterface

// Cross-trigger pads. In wire-OR mode the line a port reads back carries its
// own request as well as the remote one.
interface amu_xtrig_if #(
    parameter integer PORTS = 4
);
  logic [PORTS-1:0] req_o;
  logic [PORTS-1:0] ack_o;
  logic [PORTS-1:0] remote_req = '0;
  logic [PORTS-1:0] remote_ack = '0;
  logic [PORTS-1:0] wired = '0;
  logic [PORTS-1:0] req_i;
  logic [PORTS-1:0] ack_i;

  assign req_i = remote_req | (wired & req_o);
  assign ack_i = remote_ack & ~wired;
endinterface
