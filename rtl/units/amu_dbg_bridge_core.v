// JTAG bridge, core side: takes a request level and performs it as one AXI4-Lite access.
module amu_dbg_bridge_core (
    clk_i,
    rst_ni,
    req_i,
    tck_up_i,
    up_seen_i,
    disable_i,
    req_write_i,
    req_addr_i,
    req_wdata_i,
    ack_o,
    up_o,
    resp_code_o,
    resp_data_o,
    m_axil_awvalid_o,
    m_axil_awready_i,
    m_axil_awaddr_o,
    m_axil_wvalid_o,
    m_axil_wready_i,
    m_axil_wdata_o,
    m_axil_wstrb_o,
    m_axil_bvalid_i,
    m_axil_bready_o,
    m_axil_bresp_i,
    m_axil_arvalid_o,
    m_axil_arready_i,
    m_axil_araddr_o,
    m_axil_rvalid_i,
    m_axil_rready_o,
    m_axil_rdata_i,
    m_axil_rresp_i
);

  `include "amu_defs.vh"

  localparam integer STRB_W = DBG_DATA_W / 8;
  localparam [1:0] RESP_OKAY = 2'b00;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] START = 2'd0;  // TCK domain to see the reset, then the core up
  localparam [STATE_W-1:0] IDLE = 2'd1;
  localparam [STATE_W-1:0] ISSUE = 2'd2;
  localparam [STATE_W-1:0] ANSWER = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire req_i;
  input wire tck_up_i;
  input wire up_seen_i;
  input wire disable_i;
  input wire req_write_i;
  input wire [DBG_ADDR_W-1:0] req_addr_i;
  input wire [DBG_DATA_W-1:0] req_wdata_i;
  output wire ack_o;
  output wire up_o;
  output wire [DBG_STATUS_W-1:0] resp_code_o;
  output wire [DBG_DATA_W-1:0] resp_data_o;
  output wire m_axil_awvalid_o;
  input wire m_axil_awready_i;
  output wire [DBG_ADDR_W-1:0] m_axil_awaddr_o;
  output wire m_axil_wvalid_o;
  input wire m_axil_wready_i;
  output wire [DBG_DATA_W-1:0] m_axil_wdata_o;
  output wire [STRB_W-1:0] m_axil_wstrb_o;
  input wire m_axil_bvalid_i;
  output wire m_axil_bready_o;
  input wire [1:0] m_axil_bresp_i;
  output wire m_axil_arvalid_o;
  input wire m_axil_arready_i;
  output wire [DBG_ADDR_W-1:0] m_axil_araddr_o;
  input wire m_axil_rvalid_i;
  output wire m_axil_rready_o;
  input wire [DBG_DATA_W-1:0] m_axil_rdata_i;
  input wire [1:0] m_axil_rresp_i;

  reg  [     STATE_W-1:0] state_q;
  reg                     up_q;
  reg                     withdrawn_q;
  reg                     awvalid_q;
  reg                     wvalid_q;
  reg                     arvalid_q;
  reg                     ack_q;

  // REQUEST AND ANSWER PAYLOADS
  // The request payload is read from the TCK domain only while req_i is
  // high, and the answer payload is held while ack_o is high. Neither is
  // reset, so an answer in flight survives a core reset unchanged.
  reg                     write_q;
  reg  [  DBG_ADDR_W-1:0] addr_q;
  reg  [  DBG_DATA_W-1:0] wdata_q;
  reg  [DBG_STATUS_W-1:0] resp_code_q;
  reg  [  DBG_DATA_W-1:0] resp_data_q;

  wire                    take = (state_q == IDLE) & req_i & tck_up_i;
  wire                    b_done = m_axil_bvalid_i & m_axil_bready_o;
  wire                    r_done = m_axil_rvalid_i & m_axil_rready_o;
  wire                    done = b_done | r_done;
  wire                    lost = withdrawn_q | ~req_i | ~tck_up_i;
  wire [             1:0] resp = write_q ? m_axil_bresp_i : m_axil_rresp_i;

  always @(posedge clk_i) begin
    if (take) begin
      write_q <= req_write_i;
      addr_q  <= req_addr_i;
      wdata_q <= req_wdata_i;
    end
    if ((state_q == ISSUE) & done) begin
      resp_code_q <= resp == RESP_OKAY ? DBG_ST_DONE : DBG_ST_FAILED;
      resp_data_q <= ~write_q & (resp == RESP_OKAY) ? m_axil_rdata_i : {DBG_DATA_W{1'b0}};
    end else if (take & disable_i) begin
      resp_code_q <= DBG_ST_DISABLED;
      resp_data_q <= {DBG_DATA_W{1'b0}};
    end
  end

  // HANDSHAKE AND ACCESS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= START;
      up_q        <= 1'b0;
      withdrawn_q <= 1'b0;
      awvalid_q   <= 1'b0;
      wvalid_q    <= 1'b0;
      arvalid_q   <= 1'b0;
      ack_q       <= 1'b0;
    end else begin
      case (state_q)
        // The up level stays low until the TCK domain has seen it low, so
        // that every request raised before the TCK domain saw this reset
        // has been ended there before a request is taken here.
        START: begin
          if (!up_q) begin
            up_q <= ~up_seen_i;
          end else if (up_seen_i) begin
            state_q <= IDLE;
          end
        end
        IDLE: begin
          if (take) begin
            if (disable_i) begin
              state_q <= ANSWER;
              ack_q   <= 1'b1;
            end else begin
              state_q     <= ISSUE;
              withdrawn_q <= 1'b0;
              awvalid_q   <= req_write_i;
              wvalid_q    <= req_write_i;
              arvalid_q   <= ~req_write_i;
            end
          end
        end
        ISSUE: begin
          if (m_axil_awready_i) begin
            awvalid_q <= 1'b0;
          end
          if (m_axil_wready_i) begin
            wvalid_q <= 1'b0;
          end
          if (m_axil_arready_i) begin
            arvalid_q <= 1'b0;
          end
          if (~req_i | ~tck_up_i) begin
            withdrawn_q <= 1'b1;
          end
          // A request withdrawn by a TCK reset while its access was on the
          // bus gets no answer, so the next request is never given it.
          if (done) begin
            if (lost) begin
              state_q <= IDLE;
            end else begin
              state_q <= ANSWER;
              ack_q   <= 1'b1;
            end
          end
        end
        default: begin
          if (!req_i) begin
            state_q <= IDLE;
            ack_q   <= 1'b0;
          end
        end
      endcase
    end
  end

  assign ack_o            = ack_q;
  assign up_o             = up_q;
  assign resp_code_o      = resp_code_q;
  assign resp_data_o      = resp_data_q;

  assign m_axil_awvalid_o = awvalid_q;
  assign m_axil_awaddr_o  = addr_q;
  assign m_axil_wvalid_o  = wvalid_q;
  assign m_axil_wdata_o   = wdata_q;
  assign m_axil_wstrb_o   = {STRB_W{1'b1}};
  assign m_axil_bready_o  = (state_q == ISSUE) & write_q;
  assign m_axil_arvalid_o = arvalid_q;
  assign m_axil_araddr_o  = addr_q;
  assign m_axil_rready_o  = (state_q == ISSUE) & ~write_q;

endmodule
