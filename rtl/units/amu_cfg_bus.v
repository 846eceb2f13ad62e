// Configuration bus master with the posted-write queue and the check read port.
module amu_cfg_bus (
    clk_i,
    rst_ni,
    push_valid_i,
    push_unit_i,
    push_bank_i,
    push_banked_i,
    push_addr_i,
    push_wdata_i,
    queue_full_o,
    write_idle_o,
    banked_pending_o,
    hrd_valid_i,
    hrd_unit_i,
    hrd_bank_i,
    hrd_addr_i,
    hrd_waitable_i,
    hrd_taken_o,
    hrd_rvalid_o,
    hrd_rerr_o,
    hrd_rdata_o,
    chk_start_i,
    chk_valid_i,
    chk_unit_i,
    chk_bank_i,
    chk_addr_i,
    chk_load_o,
    chk_rvalid_o,
    chk_rerr_o,
    chk_rdata_o,
    req_check_o,
    cfgbus_write_o,
    cfgbus_bank_o,
    cfgbus_addr_o,
    cfgbus_wdata_o,
    lnk_cfgbus_valid_o,
    lnk_cfgbus_ready_i,
    lnk_cfgbus_rvalid_i,
    lnk_cfgbus_rdata_i,
    cal_cfgbus_valid_o,
    cal_cfgbus_ready_i,
    cal_cfgbus_rvalid_i,
    cal_cfgbus_rerr_i,
    cal_cfgbus_rdata_i,
    pus_cfgbus_valid_o,
    pus_cfgbus_ready_i,
    pus_cfgbus_rvalid_i,
    pus_cfgbus_rerr_i,
    pus_cfgbus_rdata_i,
    eg_cfgbus_valid_o,
    eg_cfgbus_ready_i,
    eg_cfgbus_rvalid_i,
    eg_cfgbus_rerr_i,
    eg_cfgbus_rdata_i,
    dbg_cfgbus_valid_o,
    dbg_cfgbus_ready_i,
    dbg_cfgbus_rvalid_i,
    dbg_cfgbus_rdata_i,
    tau_cfgbus_valid_o,
    tau_cfgbus_ready_i,
    tau_cfgbus_rvalid_i,
    tau_cfgbus_rerr_i,
    tau_cfgbus_rdata_i
);

  `include "amu_defs.vh"

  parameter integer STEAL_MAX = 2;  // host requests that may delay one check

  localparam integer UNIT_W = CFGBUS_UNIT_W;
  localparam integer UNITS = 6;  // unit code is the index
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer QUEUE_CNT_W = 3;
  localparam integer STEAL_W = 4;
  localparam integer SRC_W = 2;

  localparam [SRC_W-1:0] SRC_QUEUE = 2'd0;
  localparam [SRC_W-1:0] SRC_HOST = 2'd1;
  localparam [SRC_W-1:0] SRC_CHECK = 2'd2;

  localparam [QUEUE_CNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_CNT_W-1:0];
  localparam [STEAL_W-1:0] STEAL_RESET = STEAL_MAX[STEAL_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire push_valid_i;
  input wire [UNIT_W-1:0] push_unit_i;
  input wire push_bank_i;
  input wire push_banked_i;
  input wire [CFGBUS_ADDR_W-1:0] push_addr_i;
  input wire [CFGBUS_DATA_W-1:0] push_wdata_i;
  output wire queue_full_o;
  output wire write_idle_o;
  output wire banked_pending_o;
  input wire hrd_valid_i;
  input wire [UNIT_W-1:0] hrd_unit_i;
  input wire hrd_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] hrd_addr_i;
  input wire hrd_waitable_i;
  output wire hrd_taken_o;
  output wire hrd_rvalid_o;
  output wire hrd_rerr_o;
  output wire [CFGBUS_DATA_W-1:0] hrd_rdata_o;
  input wire chk_start_i;
  input wire chk_valid_i;
  input wire [UNIT_W-1:0] chk_unit_i;
  input wire chk_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] chk_addr_i;
  output wire chk_load_o;
  output wire chk_rvalid_o;
  output wire chk_rerr_o;
  output wire [CFGBUS_DATA_W-1:0] chk_rdata_o;
  output wire req_check_o;
  output wire cfgbus_write_o;
  output wire cfgbus_bank_o;
  output wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_o;
  output wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_o;
  output wire lnk_cfgbus_valid_o;
  input wire lnk_cfgbus_ready_i;
  input wire lnk_cfgbus_rvalid_i;
  input wire [CFGBUS_DATA_W-1:0] lnk_cfgbus_rdata_i;
  output wire cal_cfgbus_valid_o;
  input wire cal_cfgbus_ready_i;
  input wire cal_cfgbus_rvalid_i;
  input wire cal_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] cal_cfgbus_rdata_i;
  output wire pus_cfgbus_valid_o;
  input wire pus_cfgbus_ready_i;
  input wire pus_cfgbus_rvalid_i;
  input wire pus_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] pus_cfgbus_rdata_i;
  output wire eg_cfgbus_valid_o;
  input wire eg_cfgbus_ready_i;
  input wire eg_cfgbus_rvalid_i;
  input wire eg_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] eg_cfgbus_rdata_i;
  output wire dbg_cfgbus_valid_o;
  input wire dbg_cfgbus_ready_i;
  input wire dbg_cfgbus_rvalid_i;
  input wire [CFGBUS_DATA_W-1:0] dbg_cfgbus_rdata_i;
  output wire tau_cfgbus_valid_o;
  input wire tau_cfgbus_ready_i;
  input wire tau_cfgbus_rvalid_i;
  input wire tau_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] tau_cfgbus_rdata_i;

  // UNIT PORTS BY CODE
  wire [UNITS-1:0] unit_ready = {
    tau_cfgbus_ready_i,
    dbg_cfgbus_ready_i,
    eg_cfgbus_ready_i,
    pus_cfgbus_ready_i,
    cal_cfgbus_ready_i,
    lnk_cfgbus_ready_i
  };
  wire [UNITS-1:0] unit_rvalid = {
    tau_cfgbus_rvalid_i,
    dbg_cfgbus_rvalid_i,
    eg_cfgbus_rvalid_i,
    pus_cfgbus_rvalid_i,
    cal_cfgbus_rvalid_i,
    lnk_cfgbus_rvalid_i
  };
  // amu_lnk and amu_dbg hold no protected table
  wire [UNITS-1:0] unit_rerr = {
    tau_cfgbus_rerr_i, 1'b0, eg_cfgbus_rerr_i, pus_cfgbus_rerr_i, cal_cfgbus_rerr_i, 1'b0
  };
  wire [UNITS*CFGBUS_DATA_W-1:0] unit_rdata = {
    tau_cfgbus_rdata_i,
    dbg_cfgbus_rdata_i,
    eg_cfgbus_rdata_i,
    pus_cfgbus_rdata_i,
    cal_cfgbus_rdata_i,
    lnk_cfgbus_rdata_i
  };

  // WRITE QUEUE
  reg [UNIT_W-1:0] queue_unit_q[0:QUEUE_DEPTH-1];
  reg queue_bank_q[0:QUEUE_DEPTH-1];
  reg queue_banked_q[0:QUEUE_DEPTH-1];
  reg [CFGBUS_ADDR_W-1:0] queue_addr_q[0:QUEUE_DEPTH-1];
  reg [CFGBUS_DATA_W-1:0] queue_wdata_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr_q;
  reg [QUEUE_PTR_W-1:0] queue_rd_ptr_q;
  reg [QUEUE_CNT_W-1:0] queue_count_q;
  reg [QUEUE_CNT_W-1:0] queue_banked_count_q;

  wire queue_empty = queue_count_q == {QUEUE_CNT_W{1'b0}};
  wire queue_pop;
  wire head_banked = queue_banked_q[queue_rd_ptr_q];

  assign queue_full_o = queue_count_q == QUEUE_FULL;

  always @(posedge clk_i) begin
    if (push_valid_i) begin
      queue_unit_q[queue_wr_ptr_q]   <= push_unit_i;
      queue_bank_q[queue_wr_ptr_q]   <= push_bank_i;
      queue_banked_q[queue_wr_ptr_q] <= push_banked_i;
      queue_addr_q[queue_wr_ptr_q]   <= push_addr_i;
      queue_wdata_q[queue_wr_ptr_q]  <= push_wdata_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_ptr_q       <= {QUEUE_PTR_W{1'b0}};
      queue_rd_ptr_q       <= {QUEUE_PTR_W{1'b0}};
      queue_count_q        <= {QUEUE_CNT_W{1'b0}};
      queue_banked_count_q <= {QUEUE_CNT_W{1'b0}};
    end else begin
      if (push_valid_i) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{(QUEUE_CNT_W - 1) {1'b0}}, push_valid_i}
          - {{(QUEUE_CNT_W - 1) {1'b0}}, queue_pop};
      queue_banked_count_q <= queue_banked_count_q
          + {{(QUEUE_CNT_W - 1) {1'b0}}, push_valid_i & push_banked_i}
          - {{(QUEUE_CNT_W - 1) {1'b0}}, queue_pop & head_banked};
    end
  end

  // REQUEST REGISTER
  // The bus fields come straight from this register. A host read keeps its
  // own copy until it is taken, so it can be withdrawn for the check when a
  // unit holds ready low for the pipeline.
  reg [UNITS-1:0] req_sel_q;
  reg [SRC_W-1:0] req_src_q;
  reg req_write_q;
  reg req_bank_q;
  reg req_banked_q;
  reg [CFGBUS_ADDR_W-1:0] req_addr_q;
  reg [CFGBUS_DATA_W-1:0] req_wdata_q;
  reg [STEAL_W-1:0] steal_left_q;

  wire req_valid = |req_sel_q;
  wire req_taken = |(req_sel_q & unit_ready);
  wire req_free = ~req_valid | req_taken;
  wire host_stuck = req_valid & ~req_taken & (req_src_q == SRC_HOST);
  wire hrd_ready = hrd_valid_i & ~(req_valid & (req_src_q == SRC_HOST));
  wire host_urgent = ~queue_empty | (hrd_ready & ~hrd_waitable_i);
  wire steal = (steal_left_q != {STEAL_W{1'b0}}) & host_urgent;

  // SOURCE CHOICE
  // The check comes first unless it can spare a cycle. A host read that may
  // wait for the pipeline never enters while the check wants the bus.
  wire load_check = chk_valid_i & ((req_free & ~steal) | host_stuck);
  wire load_queue = req_free & ~load_check & ~queue_empty;
  wire load_host = req_free & ~load_check & queue_empty & hrd_ready
      & ~(chk_valid_i & hrd_waitable_i);
  wire load_none = req_free & ~load_check & ~load_queue & ~load_host;

  assign queue_pop   = load_queue;
  assign chk_load_o  = load_check;
  assign hrd_taken_o = req_taken & (req_src_q == SRC_HOST);

  function [UNITS-1:0] unit_onehot;
    input [UNIT_W-1:0] unit;
    integer code;
    begin
      for (code = 0; code < UNITS; code = code + 1) begin
        unit_onehot[code] = unit == code[UNIT_W-1:0];
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sel_q    <= {UNITS{1'b0}};
      req_src_q    <= SRC_QUEUE;
      req_write_q  <= 1'b0;
      req_banked_q <= 1'b0;
      steal_left_q <= {STEAL_W{1'b0}};
    end else begin
      if (load_check) begin
        req_sel_q    <= unit_onehot(chk_unit_i);
        req_src_q    <= SRC_CHECK;
        req_write_q  <= 1'b0;
        req_banked_q <= 1'b0;
      end else if (load_queue) begin
        req_sel_q    <= unit_onehot(queue_unit_q[queue_rd_ptr_q]);
        req_src_q    <= SRC_QUEUE;
        req_write_q  <= 1'b1;
        req_banked_q <= head_banked;
      end else if (load_host) begin
        req_sel_q    <= unit_onehot(hrd_unit_i);
        req_src_q    <= SRC_HOST;
        req_write_q  <= 1'b0;
        req_banked_q <= 1'b0;
      end else if (load_none) begin
        req_sel_q   <= {UNITS{1'b0}};
        req_write_q <= 1'b0;
      end

      if (chk_start_i) begin
        steal_left_q <= STEAL_RESET;
      end else if (chk_valid_i & req_free & steal) begin
        steal_left_q <= steal_left_q - 1'b1;
      end
    end
  end

  // The units' ready looks at the bank even without a request, so the bank
  // is reset to keep it known.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_bank_q <= 1'b0;
    end else if (load_check) begin
      req_bank_q <= chk_bank_i;
    end else if (load_queue) begin
      req_bank_q <= queue_bank_q[queue_rd_ptr_q];
    end else if (load_host) begin
      req_bank_q <= hrd_bank_i;
    end
  end

  always @(posedge clk_i) begin
    if (load_check) begin
      req_addr_q  <= chk_addr_i;
      req_wdata_q <= {CFGBUS_DATA_W{1'b0}};
    end else if (load_queue) begin
      req_addr_q  <= queue_addr_q[queue_rd_ptr_q];
      req_wdata_q <= queue_wdata_q[queue_rd_ptr_q];
    end else if (load_host) begin
      req_addr_q  <= hrd_addr_i;
      req_wdata_q <= {CFGBUS_DATA_W{1'b0}};
    end
  end

  assign cfgbus_write_o = req_write_q;
  assign cfgbus_bank_o = req_bank_q;
  assign cfgbus_addr_o = req_addr_q;
  assign cfgbus_wdata_o = req_wdata_q;
  assign lnk_cfgbus_valid_o = req_sel_q[0];
  assign cal_cfgbus_valid_o = req_sel_q[1];
  assign pus_cfgbus_valid_o = req_sel_q[2];
  assign eg_cfgbus_valid_o = req_sel_q[3];
  assign dbg_cfgbus_valid_o = req_sel_q[4];
  assign tau_cfgbus_valid_o = req_sel_q[5];
  assign req_check_o = req_valid & (req_src_q == SRC_CHECK);

  assign write_idle_o = queue_empty & ~(req_valid & req_write_q);
  assign banked_pending_o   = (queue_banked_count_q != {QUEUE_CNT_W{1'b0}})
      | (req_valid & req_write_q & req_banked_q);

  // READ RETURN
  // Units answer exactly CFGBUS_RD_LAT cycles after taking a read and drive
  // zero otherwise, so the data are simply ORed.
  reg [CFGBUS_RD_LAT-1:0] ret_valid_q;
  reg [CFGBUS_RD_LAT-1:0] ret_check_q;
  wire read_taken = req_taken & ~req_write_q;
  wire any_rvalid = |unit_rvalid;
  wire any_rerr = |(unit_rvalid & unit_rerr);
  reg [CFGBUS_DATA_W-1:0] any_rdata;
  integer unit;

  always @(*) begin
    any_rdata = {CFGBUS_DATA_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      any_rdata = any_rdata | unit_rdata[unit*CFGBUS_DATA_W+:CFGBUS_DATA_W];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= {CFGBUS_RD_LAT{1'b0}};
      ret_check_q <= {CFGBUS_RD_LAT{1'b0}};
    end else begin
      ret_valid_q <= {ret_valid_q[CFGBUS_RD_LAT-2:0], read_taken};
      ret_check_q <= {ret_check_q[CFGBUS_RD_LAT-2:0], req_src_q == SRC_CHECK};
    end
  end

  wire ret_now = ret_valid_q[CFGBUS_RD_LAT-1] & any_rvalid;

  assign chk_rvalid_o = ret_now & ret_check_q[CFGBUS_RD_LAT-1];
  assign chk_rerr_o   = any_rerr;
  assign chk_rdata_o  = any_rdata;
  assign hrd_rvalid_o = ret_now & ~ret_check_q[CFGBUS_RD_LAT-1];
  assign hrd_rerr_o   = any_rerr;
  assign hrd_rdata_o  = any_rdata;

endmodule
