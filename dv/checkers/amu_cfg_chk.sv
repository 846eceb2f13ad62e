// Assertions on the host port, write queue, configuration bus, banks and commit check of amu_cfg

module amu_cfg_chk (
    input logic        clk_i,
    input logic        rst_ni,
    // host port
    input logic        s_axil_awvalid_i,
    input logic        s_axil_awready_o,
    input logic [15:0] s_axil_awaddr_i,
    input logic        s_axil_wvalid_i,
    input logic        s_axil_wready_o,
    input logic [31:0] s_axil_wdata_i,
    input logic [ 3:0] s_axil_wstrb_i,
    input logic        s_axil_bvalid_o,
    input logic        s_axil_bready_i,
    input logic [ 1:0] s_axil_bresp_o,
    input logic        s_axil_arvalid_i,
    input logic        s_axil_arready_o,
    input logic [15:0] s_axil_araddr_i,
    input logic        s_axil_rvalid_o,
    input logic        s_axil_rready_i,
    input logic [31:0] s_axil_rdata_o,
    input logic [ 1:0] s_axil_rresp_o,
    // configuration bus
    input logic        cfgbus_write_o,
    input logic        cfgbus_bank_o,
    input logic [11:0] cfgbus_addr_o,
    input logic [31:0] cfgbus_wdata_o,
    input logic        lnk_cfgbus_valid_o,
    input logic        lnk_cfgbus_ready_i,
    input logic        lnk_cfgbus_rvalid_i,
    input logic        cal_cfgbus_valid_o,
    input logic        cal_cfgbus_ready_i,
    input logic        cal_cfgbus_rvalid_i,
    input logic        pus_cfgbus_valid_o,
    input logic        pus_cfgbus_ready_i,
    input logic        pus_cfgbus_rvalid_i,
    // events
    input logic        lnk_evt_valid_i,
    input logic        lnk_evt_predicted_i,
    input logic        cfg_evt_valid_o,
    input logic        cfg_evt_bank_o,
    input logic        ofm_retire_valid_i,
    input logic        ofm_retire_bank_i,
    input logic        cfg_commit_pulse_o,
    // internal
    input logic        sweep_done,
    input logic        push_valid,
    input logic [ 1:0] push_unit,
    input logic        push_bank,
    input logic [11:0] push_addr,
    input logic [31:0] push_wdata,
    input logic        queue_full,
    input logic        active_bank,
    input logic [ 1:0] commit_state,
    input logic [ 7:0] inflight,
    input logic        chk_start,
    input logic        check_decide,
    input logic        check_complete,
    input logic        req_check
);

  `include "amu_defs.vh"

  localparam int QUEUE_DEPTH = 4;
  localparam int ENTRY_W = 2 + 1 + CFGBUS_ADDR_W + CFGBUS_DATA_W;  // unit, bank, address, data
  localparam int EVT_FIFO_DEPTH = 16;
  localparam logic [1:0] ST_CHECKING = 2'd1;
  localparam logic [1:0] ST_ARMED = 2'd2;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic in_reset;
  assign in_reset = !rst_ni;

  logic [31:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  // HOST PORT BOOKKEEPING
  logic aw_take, w_take, ar_take, b_take, r_take;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take  = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign b_take  = s_axil_bvalid_o && s_axil_bready_i;
  assign r_take  = s_axil_rvalid_o && s_axil_rready_i;

  logic        aw_open_q;  // address taken, response not yet taken
  logic        w_open_q;
  logic        ar_open_q;
  logic        accepted_q;  // both halves of the open write taken
  logic [31:0] accept_cycle_q;
  logic        write_accept;
  assign write_accept = !accepted_q && (aw_open_q || aw_take) && (w_open_q || w_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q      <= 1'b0;
      w_open_q       <= 1'b0;
      ar_open_q      <= 1'b0;
      accepted_q     <= 1'b0;
      accept_cycle_q <= '0;
    end else begin
      if (aw_take) aw_open_q <= 1'b1;
      else if (b_take) aw_open_q <= 1'b0;
      if (w_take) w_open_q <= 1'b1;
      else if (b_take) w_open_q <= 1'b0;
      if (ar_take) ar_open_q <= 1'b1;
      else if (r_take) ar_open_q <= 1'b0;
      if (write_accept) begin
        accepted_q     <= 1'b1;
        accept_cycle_q <= cycle_q;
      end else if (b_take) begin
        accepted_q <= 1'b0;
      end
    end
  end

  // HOST PORT
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable(
      s_axil_awaddr_i
  ))
  else $error("amu_cfg: host dropped or changed AW before awready");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i
      && $stable(
      s_axil_wdata_i
  ) && $stable(
      s_axil_wstrb_i
  ))
  else $error("amu_cfg: host dropped or changed W before wready");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable(
      s_axil_araddr_i
  ))
  else $error("amu_cfg: host dropped or changed AR before arready");

  a_b_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ))
  else $error("amu_cfg: B dropped or changed before bready");

  a_r_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o
      && $stable(
      s_axil_rdata_o
  ) && $stable(
      s_axil_rresp_o
  ))
  else $error("amu_cfg: R dropped or changed before rready");

  a_resp_codes :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (s_axil_bvalid_o |-> s_axil_bresp_o != RESP_EXOKAY && s_axil_bresp_o != RESP_DECERR)
      and (s_axil_rvalid_o |-> s_axil_rresp_o != RESP_EXOKAY && s_axil_rresp_o != RESP_DECERR))
  else $error("amu_cfg: response other than OKAY or SLVERR");

  a_closed_in_sweep :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !sweep_done |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  else $error("amu_cfg: host port ready before the bank-clear sweep ended");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (aw_take |-> !aw_open_q) and (w_take |-> !w_open_q))
  else $error("amu_cfg: second write taken before the first was answered");

  a_one_read :
  assert property (@(posedge clk_i) disable iff (in_reset) ar_take |-> !ar_open_q)
  else $error("amu_cfg: second read taken before the first was answered");

  a_b_after_write :
  assert property (@(posedge clk_i) disable iff (in_reset) s_axil_bvalid_o |-> accepted_q)
  else $error("amu_cfg: write response without an accepted write");

  a_r_after_read :
  assert property (@(posedge clk_i) disable iff (in_reset) s_axil_rvalid_o |-> ar_open_q)
  else $error("amu_cfg: read response without an accepted read");

  // CONFIGURATION BUS
  logic [2:0] bus_valid, bus_ready, bus_rvalid, bus_taken;
  assign bus_valid  = {pus_cfgbus_valid_o, cal_cfgbus_valid_o, lnk_cfgbus_valid_o};
  assign bus_ready  = {pus_cfgbus_ready_i, cal_cfgbus_ready_i, lnk_cfgbus_ready_i};
  assign bus_rvalid = {pus_cfgbus_rvalid_i, cal_cfgbus_rvalid_i, lnk_cfgbus_rvalid_i};
  assign bus_taken  = bus_valid & bus_ready;

  a_bus_one_unit :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(bus_valid))
  else $error("amu_cfg: request raised to more than one unit");

  a_bus_known :
  assert property (@(posedge clk_i) disable iff (in_reset) |bus_valid |-> !$isunknown(
      {cfgbus_write_o, cfgbus_bank_o, cfgbus_addr_o, cfgbus_wdata_o}
  ))
  else $error("amu_cfg: unknown request field");

  for (genvar unit = 0; unit < 3; unit++) begin : g_unit
    a_rvalid_latency :
    assert property (@(posedge clk_i) disable iff (in_reset)
        bus_taken[unit] && !cfgbus_write_o |-> ##CFGBUS_RD_LAT bus_rvalid[unit])
    else $error("amu_cfg: unit %0d gave no read data %0d cycles after a read", unit, CFGBUS_RD_LAT);

    a_rvalid_cause :
    assert property (@(posedge clk_i) disable iff (in_reset) bus_rvalid[unit] |-> $past(
        bus_taken[unit] && !cfgbus_write_o, CFGBUS_RD_LAT
    ))
    else
      $error(
          "amu_cfg: unit %0d gave read data without a read %0d cycles before", unit, CFGBUS_RD_LAT
      );
  end

  a_check_never_waits :
  assert property (@(posedge clk_i) disable iff (in_reset)
      req_check && commit_state == ST_CHECKING |-> |bus_taken)
  else $error("amu_cfg: a unit held ready low for a check read");

  // Banked writes only go to a bank that no event in flight names
  logic [3:0] inflight_bank[2];
  assign inflight_bank[0] = inflight[3:0];
  assign inflight_bank[1] = inflight[7:4];

  a_write_shadow_only :
  assert property (@(posedge clk_i) disable iff (in_reset)
      |bus_taken[2:1] && cfgbus_write_o |-> cfgbus_bank_o != active_bank
      && inflight_bank[cfgbus_bank_o] == '0)
  else $error("amu_cfg: table write to the active bank or to a bank still in flight");

  // WRITE QUEUE ORDER
  logic [ENTRY_W-1:0] queue_model_q[QUEUE_DEPTH + 1];  // the queue and the request register
  int unsigned queue_count_q;
  logic bus_write_taken;
  logic [ENTRY_W-1:0] bus_write_seen;
  logic order_bad;
  logic [1:0] taken_unit;

  always_comb begin
    taken_unit = bus_taken[2] ? 2'd2 : (bus_taken[1] ? 2'd1 : 2'd0);
    bus_write_taken = |bus_taken && cfgbus_write_o;
    bus_write_seen = {taken_unit, cfgbus_bank_o, cfgbus_addr_o, cfgbus_wdata_o};
    order_bad = bus_write_taken && (queue_count_q == 0 || queue_model_q[0] != bus_write_seen);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= 0;
    end else begin
      automatic int unsigned count = queue_count_q;
      if (bus_write_taken && count != 0) begin
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          queue_model_q[entry] <= queue_model_q[entry+1];
        end
        count = count - 1;
      end
      if (push_valid && count <= QUEUE_DEPTH) begin
        queue_model_q[count] <= {push_unit, push_bank, push_addr, push_wdata};
        count = count + 1;
      end
      queue_count_q <= count;
    end
  end

  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (push_valid |-> !queue_full) and (queue_count_q <= QUEUE_DEPTH + 1))
  else $error("amu_cfg: write pushed into a full queue");

  a_queue_order :
  assert property (@(posedge clk_i) disable iff (in_reset) !order_bad)
  else $error("amu_cfg: bus write differs from the oldest queued write");

  // ONE BANK PER EVENT
  logic        evt_bank_q  [EVT_FIFO_DEPTH];
  int unsigned evt_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_count_q <= 0;
    end else begin
      automatic int unsigned count = evt_count_q;
      if (ofm_retire_valid_i && count != 0) begin
        for (int entry = 0; entry < EVT_FIFO_DEPTH - 1; entry++) begin
          evt_bank_q[entry] <= evt_bank_q[entry+1];
        end
        count = count - 1;
      end
      if (cfg_evt_valid_o && count < EVT_FIFO_DEPTH) begin
        evt_bank_q[count] <= cfg_evt_bank_o;
        count = count + 1;
      end
      evt_count_q <= count;
    end
  end

  a_retire_bank :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_i |-> evt_count_q != 0 && evt_bank_q[0] == ofm_retire_bank_i)
  else $error("amu_cfg: retired event's bank differs from its tagged bank");

  a_drain_no_underflow :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_i |-> inflight_bank[ofm_retire_bank_i] != '0)
  else $error("amu_cfg: drain count of bank %0d would go below zero", ofm_retire_bank_i);

  a_drain_no_overflow :
  assert property (@(posedge clk_i) disable iff (in_reset)
      inflight_bank[0] != '1 && inflight_bank[1] != '1)
  else $error("amu_cfg: drain count at its limit");

  a_flip_at_armed_tag :
  assert property (@(posedge clk_i) disable iff (in_reset) $changed(
      active_bank
  ) |-> $past(
      commit_state == ST_ARMED && lnk_evt_valid_i && !lnk_evt_predicted_i
  ) && cfg_commit_pulse_o && cfg_evt_valid_o && cfg_evt_bank_o == active_bank)
  else $error("amu_cfg: active bank changed outside an armed tag");

  a_pulse_with_flip :
  assert property (@(posedge clk_i) disable iff (in_reset) cfg_commit_pulse_o |-> $changed(
      active_bank
  ))
  else $error("amu_cfg: commit pulse without a bank switch");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (in_reset) commit_state != 2'd3)
  else $error("amu_cfg: illegal commit state");

  // CHECK TIME
  logic        check_open_q;
  logic [31:0] check_accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_open_q   <= 1'b0;
      check_accept_q <= '0;
    end else if (chk_start) begin
      check_open_q   <= 1'b1;
      check_accept_q <= accept_cycle_q;
    end else if (check_decide) begin
      check_open_q <= 1'b0;
    end
  end

  a_check_start_once :
  assert property (@(posedge clk_i) disable iff (in_reset)
      chk_start |-> !check_open_q && accepted_q)
  else $error("amu_cfg: check started while one is open or without a write");

  a_check_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      check_decide |-> check_open_q && (cycle_q - check_accept_q == CFG_CHECK_CYCLES))
  else
    $error(
        "amu_cfg: check ended %0d cycles after acceptance, not %0d",
        $sampled(
            cycle_q
        ) - check_accept_q,
        CFG_CHECK_CYCLES
    );

  a_check_complete :
  assert property (@(posedge clk_i) disable iff (in_reset) check_decide |-> check_complete)
  else $error("amu_cfg: check ended before every shadow word was folded");

endmodule
