// AXI4-Lite host slave, one read and one write at a time, with registered decode.
module amu_cfg_axil (
    clk_i,
    rst_ni,
    sweep_done_i,
    s_axil_awvalid_i,
    s_axil_awready_o,
    s_axil_awaddr_i,
    s_axil_awprot_i,
    s_axil_wvalid_i,
    s_axil_wready_o,
    s_axil_wdata_i,
    s_axil_wstrb_i,
    s_axil_bvalid_o,
    s_axil_bready_i,
    s_axil_bresp_o,
    s_axil_arvalid_i,
    s_axil_arready_o,
    s_axil_araddr_i,
    s_axil_arprot_i,
    s_axil_rvalid_o,
    s_axil_rready_i,
    s_axil_rdata_o,
    s_axil_rresp_o,
    active_bank_i,
    shadow_locked_i,
    reg_csr_we_o,
    reg_scalar_we_o,
    reg_wr_index_o,
    reg_wr_bank_o,
    reg_wr_data_o,
    reg_rd_kind_o,
    reg_rd_index_o,
    reg_rd_bank_o,
    reg_rd_data_i,
    wr_decode_o,
    commit_start_o,
    push_valid_o,
    push_unit_o,
    push_bank_o,
    push_banked_o,
    push_addr_o,
    queue_full_i,
    write_idle_i,
    hrd_valid_o,
    hrd_unit_o,
    hrd_bank_o,
    hrd_addr_o,
    hrd_waitable_o,
    hrd_taken_i,
    hrd_rvalid_i,
    hrd_rerr_i,
    hrd_rdata_i
);

  `include "amu_defs.vh"

  localparam integer HOST_ADDR_W = 16;
  localparam integer HOST_DATA_W = 32;
  localparam integer STRB_W = HOST_DATA_W / 8;
  localparam integer KIND_W = 2;
  localparam integer INDEX_W = 7;
  localparam integer UNIT_W = CFGBUS_UNIT_W;

  localparam [KIND_W-1:0] KIND_CSR = 2'd0;
  localparam [KIND_W-1:0] KIND_SCALAR = 2'd1;
  localparam [KIND_W-1:0] KIND_UNIT = 2'd2;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam integer WR_STATE_W = 2;
  localparam [WR_STATE_W-1:0] WR_IDLE = 2'd0;
  localparam [WR_STATE_W-1:0] WR_ACT = 2'd1;
  localparam [WR_STATE_W-1:0] WR_RESP = 2'd2;

  localparam integer RD_STATE_W = 3;
  localparam [RD_STATE_W-1:0] RD_IDLE = 3'd0;
  localparam [RD_STATE_W-1:0] RD_DECODE = 3'd1;
  localparam [RD_STATE_W-1:0] RD_WAIT = 3'd2;
  localparam [RD_STATE_W-1:0] RD_BUS = 3'd3;
  localparam [RD_STATE_W-1:0] RD_RETURN = 3'd4;
  localparam [RD_STATE_W-1:0] RD_RESP = 3'd5;

  input wire clk_i;
  input wire rst_ni;
  input wire sweep_done_i;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [HOST_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  input wire [HOST_DATA_W-1:0] s_axil_wdata_i;
  input wire [STRB_W-1:0] s_axil_wstrb_i;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  output wire [1:0] s_axil_bresp_o;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  input wire [HOST_ADDR_W-1:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire [HOST_DATA_W-1:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  input wire active_bank_i;
  input wire shadow_locked_i;
  output wire reg_csr_we_o;
  output wire reg_scalar_we_o;
  output wire [INDEX_W-1:0] reg_wr_index_o;
  output wire reg_wr_bank_o;
  output wire [HOST_DATA_W-1:0] reg_wr_data_o;
  output wire [KIND_W-1:0] reg_rd_kind_o;
  output wire [INDEX_W-1:0] reg_rd_index_o;
  output wire reg_rd_bank_o;
  input wire [HOST_DATA_W-1:0] reg_rd_data_i;
  output wire wr_decode_o;
  output wire commit_start_o;
  output wire push_valid_o;
  output wire [UNIT_W-1:0] push_unit_o;
  output wire push_bank_o;
  output wire push_banked_o;
  output wire [CFGBUS_ADDR_W-1:0] push_addr_o;
  input wire queue_full_i;
  input wire write_idle_i;
  output wire hrd_valid_o;
  output wire [UNIT_W-1:0] hrd_unit_o;
  output wire hrd_bank_o;
  output wire [CFGBUS_ADDR_W-1:0] hrd_addr_o;
  output wire hrd_waitable_o;
  input wire hrd_taken_i;
  input wire hrd_rvalid_i;
  input wire hrd_rerr_i;
  input wire [HOST_DATA_W-1:0] hrd_rdata_i;

  // WRITE ADDRESS AND DATA
  reg                    aw_full_q;
  reg  [HOST_ADDR_W-1:0] aw_addr_q;
  reg                    w_full_q;
  reg  [HOST_DATA_W-1:0] w_data_q;
  reg  [     STRB_W-1:0] w_strb_q;
  reg  [ WR_STATE_W-1:0] wr_state_q;
  reg                    bvalid_q;
  reg  [            1:0] bresp_q;

  wire                   aw_take = s_axil_awvalid_i & s_axil_awready_o;
  wire                   w_take = s_axil_wvalid_i & s_axil_wready_o;
  wire                   b_done = bvalid_q & s_axil_bready_i;

  assign s_axil_awready_o = sweep_done_i & ~aw_full_q;
  assign s_axil_wready_o  = sweep_done_i & ~w_full_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (b_done) begin
        aw_full_q <= 1'b0;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (b_done) begin
        w_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // WRITE DECODE
  // The cycle after acceptance decodes the address. Lock state is taken as
  // it stood in the acceptance cycle, one register behind shadow_locked_i.
  wire                     wr_decode = aw_full_q & w_full_q & (wr_state_q == WR_IDLE);
  wire                     wmap_mapped;
  wire [       KIND_W-1:0] wmap_kind;
  wire [      INDEX_W-1:0] wmap_index;
  wire [       UNIT_W-1:0] wmap_unit;
  wire [CFGBUS_ADDR_W-1:0] wmap_unit_addr;
  wire                     wmap_banked;
  wire                     wmap_active;
  wire                     wmap_writable;
  wire                     wmap_guarded;
  wire                     wmap_commit;
  wire                     wmap_waitable;

  amu_cfg_decode u_wr_decode (
      .addr_i       (aw_addr_q),
      .mapped_o     (wmap_mapped),
      .kind_o       (wmap_kind),
      .index_o      (wmap_index),
      .unit_o       (wmap_unit),
      .unit_addr_o  (wmap_unit_addr),
      .banked_o     (wmap_banked),
      .active_view_o(wmap_active),
      .writable_o   (wmap_writable),
      .guarded_o    (wmap_guarded),
      .commit_o     (wmap_commit),
      .waitable_o   (wmap_waitable)
  );

  reg                     locked_q;
  reg                     wdec_refused_q;
  reg                     wdec_guarded_q;
  reg                     wdec_locked_q;
  reg [       KIND_W-1:0] wdec_kind_q;
  reg [      INDEX_W-1:0] wdec_index_q;
  reg [       UNIT_W-1:0] wdec_unit_q;
  reg [CFGBUS_ADDR_W-1:0] wdec_unit_addr_q;
  reg                     wdec_banked_q;
  reg                     wdec_commit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
    end else begin
      locked_q <= shadow_locked_i;
    end
  end

  always @(posedge clk_i) begin
    if (wr_decode) begin
      wdec_refused_q <= ~wmap_mapped | (w_strb_q != {STRB_W{1'b1}}) | ~wmap_writable | wmap_active;
      wdec_guarded_q <= wmap_guarded;
      wdec_locked_q <= locked_q;
      wdec_kind_q <= wmap_kind;
      wdec_index_q <= wmap_index;
      wdec_unit_q <= wmap_unit;
      wdec_unit_addr_q <= wmap_unit_addr;
      wdec_banked_q <= wmap_banked;
      wdec_commit_q <= wmap_commit;
    end
  end

  // WRITE ACTION
  wire wr_act = wr_state_q == WR_ACT;
  wire wr_error = wdec_refused_q | (wdec_guarded_q & wdec_locked_q);
  wire wr_to_unit = ~wr_error & (wdec_kind_q == KIND_UNIT);
  wire wr_act_done = wr_act & (~wr_to_unit | ~queue_full_i);

  assign wr_decode_o     = wr_decode;
  assign commit_start_o  = wr_act & ~wr_error & wdec_commit_q;
  assign reg_csr_we_o    = wr_act & ~wr_error & (wdec_kind_q == KIND_CSR);
  assign reg_scalar_we_o = wr_act & ~wr_error & (wdec_kind_q == KIND_SCALAR);
  assign reg_wr_index_o  = wdec_index_q;
  assign reg_wr_bank_o   = ~active_bank_i;
  assign reg_wr_data_o   = w_data_q;

  assign push_valid_o    = wr_act & wr_to_unit & ~queue_full_i;
  assign push_unit_o     = wdec_unit_q;
  assign push_bank_o     = wdec_banked_q & ~active_bank_i;
  assign push_banked_o   = wdec_banked_q;
  assign push_addr_o     = wdec_unit_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_IDLE;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
    end else begin
      case (wr_state_q)
        WR_IDLE: begin
          if (wr_decode) begin
            wr_state_q <= WR_ACT;
          end
        end
        WR_ACT: begin
          if (wr_act_done) begin
            wr_state_q <= WR_RESP;
            bvalid_q   <= 1'b1;
            bresp_q    <= wr_error ? RESP_SLVERR : RESP_OKAY;
          end
        end
        default: begin
          if (b_done) begin
            wr_state_q <= WR_IDLE;
            bvalid_q   <= 1'b0;
          end
        end
      endcase
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;

  // READ ADDRESS AND DECODE
  reg  [ RD_STATE_W-1:0] rd_state_q;
  reg  [HOST_ADDR_W-1:0] ar_addr_q;
  reg                    rvalid_q;
  reg  [            1:0] rresp_q;
  reg  [HOST_DATA_W-1:0] rdata_q;

  wire                   ar_take = s_axil_arvalid_i & s_axil_arready_o;
  wire                   r_done = rvalid_q & s_axil_rready_i;

  assign s_axil_arready_o = sweep_done_i & (rd_state_q == RD_IDLE);

  always @(posedge clk_i) begin
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  wire                     rmap_mapped;
  wire [       KIND_W-1:0] rmap_kind;
  wire [      INDEX_W-1:0] rmap_index;
  wire [       UNIT_W-1:0] rmap_unit;
  wire [CFGBUS_ADDR_W-1:0] rmap_unit_addr;
  wire                     rmap_banked;
  wire                     rmap_active;
  wire                     rmap_writable;
  wire                     rmap_guarded;
  wire                     rmap_commit;
  wire                     rmap_waitable;

  amu_cfg_decode u_rd_decode (
      .addr_i       (ar_addr_q),
      .mapped_o     (rmap_mapped),
      .kind_o       (rmap_kind),
      .index_o      (rmap_index),
      .unit_o       (rmap_unit),
      .unit_addr_o  (rmap_unit_addr),
      .banked_o     (rmap_banked),
      .active_view_o(rmap_active),
      .writable_o   (rmap_writable),
      .guarded_o    (rmap_guarded),
      .commit_o     (rmap_commit),
      .waitable_o   (rmap_waitable)
  );

  reg                     rdec_mapped_q;
  reg [       KIND_W-1:0] rdec_kind_q;
  reg [      INDEX_W-1:0] rdec_index_q;
  reg [       UNIT_W-1:0] rdec_unit_q;
  reg [CFGBUS_ADDR_W-1:0] rdec_unit_addr_q;
  reg                     rdec_banked_q;
  reg                     rdec_active_q;
  reg                     rdec_waitable_q;
  reg                     hrd_bank_q;

  always @(posedge clk_i) begin
    if (rd_state_q == RD_DECODE) begin
      rdec_mapped_q    <= rmap_mapped;
      rdec_kind_q      <= rmap_kind;
      rdec_index_q     <= rmap_index;
      rdec_unit_q      <= rmap_unit;
      rdec_unit_addr_q <= rmap_unit_addr;
      rdec_banked_q    <= rmap_banked;
      rdec_active_q    <= rmap_active;
      rdec_waitable_q  <= rmap_waitable;
    end
  end

  // READ ACTION
  // The bank of an active-view read is fixed in the cycle the read leaves
  // the wait for the queue, so a bank flip later on never splits it.
  wire rd_wait = rd_state_q == RD_WAIT;
  wire rd_view_bank = rdec_active_q ? active_bank_i : ~active_bank_i;
  wire rd_go = rd_wait & rdec_mapped_q & write_idle_i;

  assign reg_rd_kind_o  = rdec_kind_q;
  assign reg_rd_index_o = rdec_index_q;
  assign reg_rd_bank_o  = rd_view_bank;

  always @(posedge clk_i) begin
    if (rd_go) begin
      hrd_bank_q <= rdec_banked_q & rd_view_bank;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      rvalid_q   <= 1'b0;
      rresp_q    <= RESP_OKAY;
      rdata_q    <= {HOST_DATA_W{1'b0}};
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_take) begin
            rd_state_q <= RD_DECODE;
          end
        end
        RD_DECODE: begin
          rd_state_q <= RD_WAIT;
        end
        RD_WAIT: begin
          if (!rdec_mapped_q) begin
            rd_state_q <= RD_RESP;
            rvalid_q   <= 1'b1;
            rresp_q    <= RESP_SLVERR;
            rdata_q    <= {HOST_DATA_W{1'b0}};
          end else if (rd_go) begin
            if (rdec_kind_q == KIND_UNIT) begin
              rd_state_q <= RD_BUS;
            end else begin
              rd_state_q <= RD_RESP;
              rvalid_q   <= 1'b1;
              rresp_q    <= RESP_OKAY;
              rdata_q    <= reg_rd_data_i;
            end
          end
        end
        RD_BUS: begin
          if (hrd_taken_i) begin
            rd_state_q <= RD_RETURN;
          end
        end
        RD_RETURN: begin
          if (hrd_rvalid_i) begin
            rd_state_q <= RD_RESP;
            rvalid_q   <= 1'b1;
            rresp_q    <= hrd_rerr_i ? RESP_SLVERR : RESP_OKAY;
            rdata_q    <= hrd_rdata_i & {HOST_DATA_W{~hrd_rerr_i}};
          end
        end
        default: begin
          if (r_done) begin
            rd_state_q <= RD_IDLE;
            rvalid_q   <= 1'b0;
          end
        end
      endcase
    end
  end

  assign hrd_valid_o     = rd_state_q == RD_BUS;
  assign hrd_unit_o      = rdec_unit_q;
  assign hrd_bank_o      = hrd_bank_q;
  assign hrd_addr_o      = rdec_unit_addr_q;
  assign hrd_waitable_o  = rdec_waitable_q;

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = rresp_q;
  assign s_axil_rdata_o  = rdata_q;

  // UNUSED INPUTS
  // Protection is ignored, and some decode outputs are only needed on the
  // other channel.
  wire unused_ok = &{1'b0, s_axil_awprot_i, s_axil_arprot_i, wmap_waitable, rmap_writable,
                     rmap_guarded, rmap_commit, 1'b0};

endmodule
