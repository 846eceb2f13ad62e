  // COVER POINTS
  // Named as the points of the top-level bench, so that the coverage report
  // counts either bench.
  localparam integer COV_MEET_HOST = 0;
  localparam integer COV_MEET_CORE_RESET = 1;
  localparam integer COV_MEET_TCK_RESET = 2;
  localparam integer COV_MEET_DISABLE = 3;

  covergroup cg_tap with function sample (bit [DBG_IR_W-1:0] instruction);
    selected: coverpoint instruction {
      bins idcode = {DBG_IR_IDCODE};
      bins dbg_access = {DBG_IR_ACCESS};
      bins dbg_status = {DBG_IR_STATUS};
      bins bypass = {DBG_IR_BYPASS};
      bins other = {[0 : DBG_IR_IDCODE - 1], [DBG_IR_IDCODE + 1 : DBG_IR_ACCESS - 1],
                    [DBG_IR_STATUS + 1 : DBG_IR_BYPASS - 1]};
    }
  endgroup

  covergroup cg_bridge_meet with function sample (int point);
    meeting: coverpoint point {
      bins host_access = {COV_MEET_HOST};
      bins core_reset = {COV_MEET_CORE_RESET};
      bins tck_reset = {COV_MEET_TCK_RESET};
      bins debug_disable = {COV_MEET_DISABLE};
    }
  endgroup

  cg_tap tap_cov = new();
  cg_bridge_meet bridge_meet_cov = new();
  bit bridge_open = 0;          // from the issuing pass to the pass that reports the end
  bit cover_rst_last = 1'b1;
  bit dbg_disable_last = 1'b0;

  function automatic void cover_cycle();
    if (!rst_n) begin
      if (cover_rst_last && bridge_open) bridge_meet_cov.sample(COV_MEET_CORE_RESET);
    end else if (bridge_open && ((axil_awvalid && axil_awready) || (axil_wvalid && axil_wready) ||
                                 (axil_arvalid && axil_arready))) begin
      bridge_meet_cov.sample(COV_MEET_HOST);
    end
    if (bridge_open && dbg_disable && !dbg_disable_last) bridge_meet_cov.sample(COV_MEET_DISABLE);
    cover_rst_last = rst_n;
    dbg_disable_last = dbg_disable;
  endfunction

  function automatic void cover_bridge(bit open);
    bridge_open = open;
  endfunction

  function automatic void cover_tck_reset();
    if (bridge_open) bridge_meet_cov.sample(COV_MEET_TCK_RESET);
    bridge_open = 0;
  endfunction

  function automatic void cover_tap(bit [DBG_IR_W-1:0] instruction);
    tap_cov.sample(instruction);
  endfunction
