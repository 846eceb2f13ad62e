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
    input logic        cal_cfgbus_rerr_i,
    input logic        pus_cfgbus_valid_o,
    input logic        pus_cfgbus_ready_i,
    input logic        pus_cfgbus_rvalid_i,
    input logic        pus_cfgbus_rerr_i,
    input logic        eg_cfgbus_valid_o,
    input logic        eg_cfgbus_ready_i,
    input logic        eg_cfgbus_rvalid_i,
    input logic        eg_cfgbus_rerr_i,
    input logic        dbg_cfgbus_valid_o,
    input logic        dbg_cfgbus_ready_i,
    input logic        dbg_cfgbus_rvalid_i,
    input logic        tau_cfgbus_valid_o,
    input logic        tau_cfgbus_ready_i,
    input logic        tau_cfgbus_rvalid_i,
    input logic        tau_cfgbus_rerr_i,
    // events
    input logic        lnk_evt_valid_i,
    input logic [31:0] lnk_evt_num_i,
    input logic        lnk_evt_predicted_i,
    input logic        cfg_evt_valid_o,
    input logic        cfg_evt_bank_o,
    input logic        ofm_retire_valid_i,
    input logic        ofm_retire_bank_i,
    input logic        cfg_commit_pulse_o,
    input logic        tmg_resync_o,
    // table protection
    input logic [19:0] ecc_uncorr_count,  // four groups of ECC_COUNT_W
    input logic        ecc_irq_o,
    // internal
    input logic        sweep_done,
    input logic        push_valid,
    input logic [ 2:0] push_unit,
    input logic        push_bank,
    input logic [11:0] push_addr,
    input logic [31:0] push_wdata,
    input logic        queue_full,
    input logic        active_bank,
    input logic [ 1:0] commit_state,
    input logic [ 3:0] commit_outcome,
    input logic [31:0] commit_event,
    input logic        shadow_locked,
    input logic [ 7:0] inflight,
    input logic        chk_start,
    input logic        check_decide,
    input logic        check_complete,
    input logic        check_crc_bad,
    input logic        req_check
);

  `include "amu_defs.vh"

  localparam int QUEUE_DEPTH = 4;
  localparam int UNITS = 6;
  localparam logic [7:0] BANKED_UNITS = 8'b0010_1110;  // by unit code: amu_cal, amu_pus, amu_eg, amu_tau
  localparam int ENTRY_W = CFGBUS_UNIT_W + 1 + CFGBUS_ADDR_W + CFGBUS_DATA_W;  // unit, bank, address, data
  localparam int EVT_FIFO_DEPTH = 16;
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_CHECKING = 2'd1;
  localparam logic [1:0] ST_ARMED = 2'd2;
  localparam logic [3:0] OUT_NONE = 4'd0;
  localparam logic [3:0] OUT_CHECKING = 4'd1;
  localparam logic [3:0] OUT_ARMED = 4'd2;
  localparam logic [3:0] OUT_SWITCHED = 4'd3;
  localparam logic [3:0] OUT_WRITE_PENDING = 4'd4;
  localparam logic [3:0] OUT_BUSY = 4'd5;
  localparam logic [3:0] OUT_TOO_LATE = 4'd6;
  localparam logic [3:0] OUT_CRC_MISMATCH = 4'd7;
  localparam logic [3:0] OUT_UNCORRECTABLE = 4'd8;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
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

  // Fields of the write being accepted
  logic [15:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;

  always_ff @(posedge clk_i) begin
    if (aw_take) aw_addr_q <= s_axil_awaddr_i;
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  assign write_addr = aw_take ? s_axil_awaddr_i : aw_addr_q;
  assign write_data = w_take ? s_axil_wdata_i : w_data_q;
  assign write_strb = w_take ? s_axil_wstrb_i : w_strb_q;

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
  logic [UNITS-1:0] bus_valid, bus_ready, bus_rvalid, bus_taken;
  assign bus_valid = {
    tau_cfgbus_valid_o,
    dbg_cfgbus_valid_o,
    eg_cfgbus_valid_o,
    pus_cfgbus_valid_o,
    cal_cfgbus_valid_o,
    lnk_cfgbus_valid_o
  };
  assign bus_ready = {
    tau_cfgbus_ready_i,
    dbg_cfgbus_ready_i,
    eg_cfgbus_ready_i,
    pus_cfgbus_ready_i,
    cal_cfgbus_ready_i,
    lnk_cfgbus_ready_i
  };
  assign bus_rvalid = {
    tau_cfgbus_rvalid_i,
    dbg_cfgbus_rvalid_i,
    eg_cfgbus_rvalid_i,
    pus_cfgbus_rvalid_i,
    cal_cfgbus_rvalid_i,
    lnk_cfgbus_rvalid_i
  };
  assign bus_taken  = bus_valid & bus_ready;

  // Read errors by unit code; amu_lnk and amu_dbg have no protected table
  logic [UNITS-1:0] bus_rerr;
  assign bus_rerr = {
    tau_cfgbus_rerr_i, 1'b0, eg_cfgbus_rerr_i, pus_cfgbus_rerr_i, cal_cfgbus_rerr_i, 1'b0
  };

  // Source of every read taken, so that its answer can be told apart
  logic [CFGBUS_RD_LAT-1:0] read_check_pipe_q;
  logic [CFGBUS_RD_LAT-1:0] read_host_pipe_q;
  logic check_read_err;
  logic host_read_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_check_pipe_q <= '0;
      read_host_pipe_q  <= '0;
    end else begin
      read_check_pipe_q <= {
        read_check_pipe_q[CFGBUS_RD_LAT-2:0], |bus_taken && !cfgbus_write_o && req_check
      };
      read_host_pipe_q <= {
        read_host_pipe_q[CFGBUS_RD_LAT-2:0], |bus_taken && !cfgbus_write_o && !req_check
      };
    end
  end

  assign check_read_err = read_check_pipe_q[CFGBUS_RD_LAT-1] && |(bus_rvalid & bus_rerr);
  assign host_read_err  = read_host_pipe_q[CFGBUS_RD_LAT-1] && |(bus_rvalid & bus_rerr);

  a_rerr_with_rvalid :
  assert property (@(posedge clk_i) disable iff (in_reset) (bus_rerr & ~bus_rvalid) == '0)
  else $error("amu_cfg: read error flag without read data");

  a_rerr_slverr :
  assert property (@(posedge clk_i) disable iff (in_reset)
      host_read_err |=> s_axil_rvalid_o && s_axil_rresp_o == RESP_SLVERR && s_axil_rdata_o == '0)
  else $error("amu_cfg: uncorrectable table read not answered SLVERR with zero data");

  // Interrupt pulse in the cycle after every uncorrectable read
  a_ecc_irq :
  assert property (@(posedge clk_i) disable iff (in_reset) ecc_irq_o == $past(
      ecc_uncorr_count != '0
  ))
  else $error("amu_cfg: ecc_irq_o differs from the uncorrectable reads of the previous cycle");

  a_bus_one_unit :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(bus_valid))
  else $error("amu_cfg: request raised to more than one unit");

  a_bus_known :
  assert property (@(posedge clk_i) disable iff (in_reset) |bus_valid |-> !$isunknown(
      {cfgbus_write_o, cfgbus_bank_o, cfgbus_addr_o, cfgbus_wdata_o}
  ))
  else $error("amu_cfg: unknown request field");

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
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
      |(bus_taken & BANKED_UNITS[UNITS-1:0]) && cfgbus_write_o |-> cfgbus_bank_o != active_bank
      && inflight_bank[cfgbus_bank_o] == '0)
  else $error("amu_cfg: table write to the active bank or to a bank still in flight");

  // WRITE QUEUE ORDER
  logic [ENTRY_W-1:0] queue_model_q[QUEUE_DEPTH + 1];  // the queue and the request register
  int unsigned queue_count_q;
  logic bus_write_taken;
  logic [ENTRY_W-1:0] bus_write_seen;
  logic order_bad;
  logic [CFGBUS_UNIT_W-1:0] taken_unit;

  always_comb begin
    taken_unit = '0;
    for (int unit = 1; unit < UNITS; unit++) begin
      if (bus_taken[unit]) taken_unit = CFGBUS_UNIT_W'(unit);
    end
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

  // COMMIT MODEL
  // Commit, tag decision and drain counts, fed from the host port and the
  // link records. The CRC verdict is taken from the design, so the CRC value
  // itself is not checked here.
  localparam int TIMER_W = $clog2(CFG_CHECK_CYCLES + 1);
  localparam int ACCEPT_LAG = 2;  // acceptance to the commit taking effect
  localparam int COUNT_W = 8;
  localparam logic [15:0] ADDR_COMMIT = 16'h0010;
  localparam logic [1:0] CODE_START = 2'd0;
  localparam logic [1:0] CODE_PENDING = 2'd1;
  localparam logic [1:0] CODE_BUSY = 2'd2;
  localparam logic [1:0] CODE_LATE = 2'd3;

  // Serial order: number is target or follows it
  function automatic logic reaches(logic [31:0] number, logic [31:0] target);
    logic [31:0] ahead;
    ahead = number - target;
    return !ahead[31];
  endfunction

  logic [           1:0] model_state_q;
  logic [           3:0] model_outcome_q;
  logic [          31:0] model_event_q;
  logic                  model_active_q;
  logic [   TIMER_W-1:0] model_timer_q;  // cycles since acceptance
  logic [   COUNT_W-1:0] model_count_q  [2];
  logic                  recent_valid_q;  // an entered event since reset or resync
  logic [          31:0] recent_number_q;  // number of the most recent one
  logic [ACCEPT_LAG-1:0] pend_q;
  logic [           1:0] pend_code_q;
  logic [          31:0] pend_event_q;
  logic                  late_q;  // entered event of E or later since acceptance
  logic [          31:0] late_event_q;

  // The running check read an uncorrectable word
  logic                  model_uncorr_q;

  // Banked writes waiting
  logic                  banked_queued;

  always_comb begin
    banked_queued = 1'b0;
    for (int entry = 0; entry <= QUEUE_DEPTH; entry++) begin
      if (entry < int'(queue_count_q)
          && BANKED_UNITS[queue_model_q[entry][ENTRY_W-1-:CFGBUS_UNIT_W]]) begin
        banked_queued = 1'b1;
      end
    end
  end

  // Refusal at acceptance, against the most recent entered event
  logic        entered;
  logic        recent_valid_now;
  logic [31:0] recent_number_now;
  logic        commit_accept;
  logic        accept_busy;
  logic        accept_late;
  logic [ 1:0] accept_code;

  assign entered = lnk_evt_valid_i && !lnk_evt_predicted_i;
  assign recent_valid_now = !tmg_resync_o && (entered || recent_valid_q);
  assign recent_number_now = entered ? lnk_evt_num_i : recent_number_q;
  assign commit_accept = write_accept && write_addr[15:2] == ADDR_COMMIT[15:2] && write_strb == '1;
  assign accept_busy = model_state_q != ST_IDLE || model_count_q[!model_active_q] != '0;
  assign accept_late = recent_valid_now && reaches(recent_number_now, write_data);
  assign accept_code = banked_queued ? CODE_PENDING
      : (accept_busy ? CODE_BUSY : (accept_late ? CODE_LATE : CODE_START));

  // Check end and flip
  logic pend_due;
  logic model_decide;
  logic decide_late;
  logic model_flip;
  logic bank_now;
  logic model_locked;

  assign pend_due = pend_q[ACCEPT_LAG-1];
  assign model_decide = model_state_q == ST_CHECKING
      && model_timer_q == TIMER_W'(CFG_CHECK_CYCLES);
  assign decide_late = !tmg_resync_o && (late_q || (entered && reaches(lnk_evt_num_i, late_event_q)));
  logic decide_uncorr;
  assign decide_uncorr = model_uncorr_q || check_read_err;
  assign model_flip = model_state_q == ST_ARMED && entered && reaches(lnk_evt_num_i, model_event_q);
  assign bank_now = model_active_q ^ model_flip;
  assign model_locked = model_state_q != ST_IDLE || model_count_q[!model_active_q] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_state_q    <= ST_IDLE;
      model_outcome_q  <= OUT_NONE;
      model_uncorr_q   <= 1'b0;
      model_event_q    <= '0;
      model_active_q   <= 1'b0;
      model_timer_q    <= '0;
      model_count_q[0] <= '0;
      model_count_q[1] <= '0;
      recent_valid_q   <= 1'b0;
      recent_number_q  <= '0;
      pend_q           <= '0;
      pend_code_q      <= CODE_START;
      pend_event_q     <= '0;
      late_q           <= 1'b0;
      late_event_q     <= '0;
    end else begin
      recent_valid_q  <= recent_valid_now;
      recent_number_q <= recent_number_now;

      // Acceptance snapshot
      pend_q <= {pend_q[ACCEPT_LAG-2:0], commit_accept};
      if (commit_accept) begin
        pend_code_q  <= accept_code;
        pend_event_q <= write_data;
      end

      // Entered events that make a running check too late
      if (commit_accept && accept_code == CODE_START) begin
        late_q       <= 1'b0;
        late_event_q <= write_data;
      end else if (tmg_resync_o) begin
        late_q <= 1'b0;
      end else if (entered && reaches(lnk_evt_num_i, late_event_q)) begin
        late_q <= 1'b1;
      end

      // State and outcome, the running commit ahead of a refusal
      if (model_state_q == ST_CHECKING) model_timer_q <= model_timer_q + 1'b1;
      if (pend_due && pend_code_q == CODE_START) model_uncorr_q <= 1'b0;
      else if (model_state_q == ST_CHECKING && check_read_err) model_uncorr_q <= 1'b1;
      if (pend_due && pend_code_q == CODE_START) begin
        model_state_q   <= ST_CHECKING;
        model_outcome_q <= OUT_CHECKING;
        model_event_q   <= pend_event_q;
        model_timer_q   <= TIMER_W'(ACCEPT_LAG + 1);
      end else if (model_decide) begin
        model_state_q   <= !decide_uncorr && !check_crc_bad && !decide_late ? ST_ARMED : ST_IDLE;
        model_outcome_q <= decide_uncorr ? OUT_UNCORRECTABLE
            : (check_crc_bad ? OUT_CRC_MISMATCH : (decide_late ? OUT_TOO_LATE : OUT_ARMED));
      end else if (model_flip) begin
        model_state_q   <= ST_IDLE;
        model_outcome_q <= OUT_SWITCHED;
      end else if (pend_due) begin
        case (pend_code_q)
          CODE_PENDING: model_outcome_q <= OUT_WRITE_PENDING;
          CODE_BUSY: model_outcome_q <= OUT_BUSY;
          default: model_outcome_q <= OUT_TOO_LATE;
        endcase
      end

      // Bank and drain counts
      model_active_q <= bank_now;
      for (int bank = 0; bank < 2; bank++) begin
        model_count_q[bank] <= model_count_q[bank]
            + COUNT_W'(lnk_evt_valid_i && bank_now == bank[0])
            - COUNT_W'(ofm_retire_valid_i && ofm_retire_bank_i == bank[0]);
      end
    end
  end

  // COMMIT RULES
  a_record_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) cfg_evt_valid_o == $past(
      lnk_evt_valid_i, CFG_TAG_DLY
  ))
  else $error("amu_cfg: tagged record not one for one with the link records");

  a_active_bank :
  assert property (@(posedge clk_i) disable iff (in_reset) active_bank == model_active_q)
  else $error("amu_cfg: active bank differs from the commit model");

  a_record_bank :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfg_evt_valid_o |-> cfg_evt_bank_o == model_active_q)
  else
    $error(
        "amu_cfg: tagged record carries bank %0d, expected %0d",
        $sampled(cfg_evt_bank_o),
        $sampled(model_active_q)
    );

  a_flip_reaches_event :
  assert property (@(posedge clk_i) disable iff (in_reset) $changed(
      active_bank
  ) |-> $past(
      reaches(lnk_evt_num_i, model_event_q)
  ))
  else $error("amu_cfg: bank switched for an event before the commit's event");

  a_flip_gives_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) model_flip |=> cfg_commit_pulse_o)
  else $error("amu_cfg: armed commit reached its event without a commit pulse");

  a_tie_too_late :
  assert property (@(posedge clk_i) disable iff (in_reset)
      model_decide && decide_late |=> commit_state != ST_ARMED && commit_outcome != OUT_ARMED
      && $stable(
      active_bank
  ))
  else $error("amu_cfg: check that ended at or after its event's tag was armed or switched");

  a_commit_state :
  assert property (@(posedge clk_i) disable iff (in_reset) commit_state == model_state_q)
  else
    $error(
        "amu_cfg: commit state %0d, expected %0d", $sampled(commit_state), $sampled(model_state_q)
    );

  a_commit_outcome :
  assert property (@(posedge clk_i) disable iff (in_reset) commit_outcome == model_outcome_q)
  else
    $error(
        "amu_cfg: commit outcome %0d, expected %0d",
        $sampled(commit_outcome),
        $sampled(model_outcome_q)
    );

  a_commit_event :
  assert property (@(posedge clk_i) disable iff (in_reset) commit_event == model_event_q)
  else
    $error(
        "amu_cfg: commit event %0d, expected %0d", $sampled(commit_event), $sampled(model_event_q)
    );

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_inflight :
    assert property (@(posedge clk_i) disable iff (in_reset)
        COUNT_W'(inflight_bank[bank]) == model_count_q[bank])
    else
      $error(
          "amu_cfg: %0d events in flight on bank %0d, expected %0d",
          $sampled(inflight_bank[bank]),
          bank,
          $sampled(model_count_q[bank])
      );
  end

  a_shadow_lock :
  assert property (@(posedge clk_i) disable iff (in_reset) shadow_locked == model_locked)
  else
    $error(
        "amu_cfg: shadow lock %0d, expected %0d", $sampled(shadow_locked), $sampled(model_locked)
    );

endmodule
