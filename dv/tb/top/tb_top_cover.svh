  // COVER POINTS
  // Sampled from the frames the sink checked against the model, the host and
  // bridge reads, the debugger's scans and the spy port beats.

  localparam integer COV_PLATEAU_WRAP = 0;
  localparam integer COV_SATURATED_BESIDE_MASKED = 1;
  localparam integer COV_COMMIT_IN_FLIGHT = 2;
  localparam integer COV_LINK_DROP_IN_COMMIT = 3;
  localparam integer COV_RESYNC_COMMIT_CHECKING = 4;
  localparam integer COV_RESYNC_COMMIT_ARMED = 5;

  localparam integer COV_SWITCH_ADJACENT = 0;
  localparam integer COV_SWITCH_SECOND_EVENT = 1;

  localparam integer COV_RETURN_AFTER_LOCK = 0;
  localparam integer COV_RETURN_AFTER_ERROR = 1;

  localparam integer COV_EG_ISOLATED = 0;
  localparam integer COV_EG_NOT_ISOLATED = 1;
  localparam integer COV_EG_VETOED = 2;

  localparam integer COV_TAU_ISOLATED = 0;
  localparam integer COV_TAU_NOT_ISOLATED = 1;
  localparam integer COV_TAU_SATURATED = 2;
  localparam integer COV_TAU_FULL_LIST = 3;
  localparam integer COV_TAU_ACROSS_WRAP = 4;
  localparam integer COV_TAU_HADRONIC_CUT = 5;
  localparam integer COV_TAU_TABLE_SWITCH = 6;

  localparam integer COV_LRJ_FIRST_ROW = 0;
  localparam integer COV_LRJ_LAST_ROW = 1;
  localparam integer COV_LRJ_PLATEAU_WRAP = 2;
  localparam integer COV_LRJ_CLAMP = 3;
  localparam integer COV_LRJ_SATURATED = 4;
  localparam integer COV_LRJ_FULL_LIST = 5;
  localparam integer COV_LRJ_THRESHOLD_SWITCH = 6;

  localparam integer COV_STRIP_NORTH = 0;
  localparam integer COV_STRIP_SOUTH = 1;
  localparam integer COV_STRIP_EAST = 2;
  localparam integer COV_STRIP_WEST = 3;

  localparam integer COV_PORT_WIRE_OR = 0;
  localparam integer COV_PORT_POINT_TO_POINT = 1;
  localparam integer COV_PORT_SEND = 0;
  localparam integer COV_PORT_RECEIVE = 1;

  localparam integer COV_INPUT_BY_LANE = 0;
  localparam integer COV_INPUT_BY_SPY_CTRL = 1;
  localparam integer COV_FRAME_BY_LANE = 2;
  localparam integer COV_FRAME_BY_SPY_CTRL = 3;
  localparam integer COV_INPUT_REARM = 4;
  localparam integer COV_FRAME_REARM = 5;

  localparam integer COV_MEET_HOST = 0;
  localparam integer COV_MEET_CORE_RESET = 1;
  localparam integer COV_MEET_TCK_RESET = 2;
  localparam integer COV_MEET_DISABLE = 3;

  localparam integer COV_SPY_NOT_FROZEN = 0;
  localparam integer COV_SPY_EMPTY_ENTRY = 1;
  localparam integer COV_SPY_AFTER_REARM = 2;
  localparam integer COV_SPY_ROW_GAP = 3;
  localparam integer COV_SPY_BEYOND_ROWS = 4;
  localparam integer COV_SPY_RECORD_GAP = 5;
  localparam integer COV_SPY_FRAME_GAP = 6;
  localparam integer COV_SPY_OUTSIDE_MAP = 7;
  localparam integer COV_SPY_WRITE_BURST = 8;
  localparam integer COV_SPY_IN_MAP = -1;

  covergroup cg_corner with function sample (int point);
    corner: coverpoint point {
      bins plateau_wrap = {COV_PLATEAU_WRAP};
      bins saturated_beside_masked = {COV_SATURATED_BESIDE_MASKED};
      bins commit_in_flight = {COV_COMMIT_IN_FLIGHT};
      bins link_drop_in_commit = {COV_LINK_DROP_IN_COMMIT};
      bins resync_commit_checking = {COV_RESYNC_COMMIT_CHECKING};
      bins resync_commit_armed = {COV_RESYNC_COMMIT_ARMED};
    }
  endgroup

  covergroup cg_bank_switch with function sample (int point);
    switch_at: coverpoint point {
      bins adjacent = {COV_SWITCH_ADJACENT}; bins second_event = {COV_SWITCH_SECOND_EVENT};
    }
  endgroup

  covergroup cg_link_return with function sample (int point);
    returned: coverpoint point {
      bins after_lock = {COV_RETURN_AFTER_LOCK}; bins after_error = {COV_RETURN_AFTER_ERROR};
    }
  endgroup

  covergroup cg_pileup with function sample (bit mode);
    mode_used: coverpoint mode {bins none = {1'b0}; bins strips = {1'b1};}
  endgroup

  covergroup cg_eg with function sample (int point);
    cluster: coverpoint point {
      bins isolated = {COV_EG_ISOLATED};
      bins not_isolated = {COV_EG_NOT_ISOLATED};
      bins vetoed = {COV_EG_VETOED};
    }
  endgroup

  covergroup cg_tau with function sample (int point);
    tau: coverpoint point {
      bins isolated = {COV_TAU_ISOLATED};
      bins not_isolated = {COV_TAU_NOT_ISOLATED};
      bins saturated = {COV_TAU_SATURATED};
      bins full_list = {COV_TAU_FULL_LIST};
      bins across_wrap = {COV_TAU_ACROSS_WRAP};
      bins hadronic_cut = {COV_TAU_HADRONIC_CUT};
      bins table_switch = {COV_TAU_TABLE_SWITCH};
    }
  endgroup

  covergroup cg_lrj with function sample (int point);
    lrj: coverpoint point {
      bins first_block_row = {COV_LRJ_FIRST_ROW};
      bins last_block_row = {COV_LRJ_LAST_ROW};
      bins plateau_wrap = {COV_LRJ_PLATEAU_WRAP};
      bins clamp = {COV_LRJ_CLAMP};
      bins saturated = {COV_LRJ_SATURATED};
      bins full_list = {COV_LRJ_FULL_LIST};
      bins threshold_switch = {COV_LRJ_THRESHOLD_SWITCH};
    }
  endgroup

  covergroup cg_tau_strip with function sample (int side);
    largest: coverpoint side {
      bins north = {COV_STRIP_NORTH};
      bins south = {COV_STRIP_SOUTH};
      bins east = {COV_STRIP_EAST};
      bins west = {COV_STRIP_WEST};
    }
  endgroup

  covergroup cg_sum_overflow with function sample (int word);
    overflow: coverpoint word {
      bins et = {0}; bins ht = {1}; bins missing_et = {2}; bins missing_ht = {3};
    }
  endgroup

  covergroup cg_xtrig_route with function sample (int lane, int target);
    input_lane: coverpoint lane {bins lane[] = {[0 : XTRIG_LANES - 1]};}
    output_lane: coverpoint target {bins target[] = {[0 : XTRIG_LANES - 1]};}
    route: cross input_lane, output_lane;
  endgroup

  covergroup cg_xtrig_port with function sample (int mode, int direction);
    signalling: coverpoint mode {
      bins wire_or = {COV_PORT_WIRE_OR}; bins point_to_point = {COV_PORT_POINT_TO_POINT};
    }
    way: coverpoint direction {bins send = {COV_PORT_SEND}; bins receive = {COV_PORT_RECEIVE};}
    port_use: cross signalling, way;
  endgroup

  covergroup cg_spy_freeze with function sample (int point);
    spy_stop: coverpoint point {
      bins input_by_lane = {COV_INPUT_BY_LANE};
      bins input_by_spy_ctrl = {COV_INPUT_BY_SPY_CTRL};
      bins frame_by_lane = {COV_FRAME_BY_LANE};
      bins frame_by_spy_ctrl = {COV_FRAME_BY_SPY_CTRL};
      bins input_rearm = {COV_INPUT_REARM};
      bins frame_rearm = {COV_FRAME_REARM};
    }
  endgroup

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

  covergroup cg_spy_slverr with function sample (int point);
    beat: coverpoint point {
      bins not_frozen = {COV_SPY_NOT_FROZEN};
      bins empty_entry = {COV_SPY_EMPTY_ENTRY};
      bins after_rearm = {COV_SPY_AFTER_REARM};
      bins row_gap = {COV_SPY_ROW_GAP};
      bins beyond_rows = {COV_SPY_BEYOND_ROWS};
      bins record_gap = {COV_SPY_RECORD_GAP};
      bins frame_gap = {COV_SPY_FRAME_GAP};
      bins outside_map = {COV_SPY_OUTSIDE_MAP};
      bins write_burst = {COV_SPY_WRITE_BURST};
    }
  endgroup

  cg_corner corner_cov = new();
  cg_bank_switch bank_switch_cov = new();
  cg_link_return link_return_cov = new();
  cg_pileup pileup_cov = new();
  cg_eg eg_cov = new();
  cg_tau tau_cov = new();
  cg_tau_strip tau_strip_cov = new();
  cg_lrj lrj_cov = new();
  cg_sum_overflow sum_overflow_cov = new();
  cg_xtrig_route route_cov = new();
  cg_xtrig_port port_cov = new();
  cg_spy_freeze spy_freeze_cov = new();
  cg_tap tap_cov = new();
  cg_bridge_meet bridge_meet_cov = new();
  cg_spy_slverr spy_slverr_cov = new();

  // COVER STATE
  int commit_state_before = 0;
  bit commit_at_tag[bit [31:0]];
  bit [NUM_LINKS-1:0] link_drops[bit [31:0]];
  bit cover_frame_seen = 0;
  bit [31:0] cover_last_number;
  bit cover_last_bank;
  int frames_since_restart = 0;
  int masked_run[NUM_LINKS];
  bit errored_since_unmask[NUM_LINKS];
  bit eg_vetoed_seen = 0;
  bit tau_cut_seen = 0;
  bit tau_frame_seen = 0;
  bit [31:0] tau_last_number;
  bit tau_last_bank;
  amu_bank_cfg tau_last_cfg;
  bit [31:0] lrj_thresholds_at_tag[bit [31:0]];  // LRJ_THR and LRJ_SEED_THR of the event's bank
  bit lrj_frame_seen = 0;
  bit [31:0] lrj_last_number;
  bit lrj_last_bank;
  bit [31:0] lrj_last_thresholds;
  bit bridge_open = 0;
  bit cover_rst_last = 0;
  bit dbg_disable_last = 0;
  bit [1:0] spy_status_read[2];  // state in the latest status read
  bit [1:0] spy_state_now[2];  // the same, moved on by SPY_CTRL writes
  int spy_entry_read[2];
  int spy_held_read[2];

  typedef struct {
    bit [3:0]  id;
    bit [19:0] address;
    int        beats;
    int        taken;
    bit [1:0]  okay_seen;  // an OKAY beat in the map, by spy
  } spy_burst_t;
  spy_burst_t spy_bursts[$];

  function automatic void cover_reset();
    commit_at_tag.delete();
    link_drops.delete();
    cover_frame_seen = 0;
    tau_frame_seen = 0;
    lrj_thresholds_at_tag.delete();
    lrj_frame_seen = 0;
    frames_since_restart = 0;
    foreach (masked_run[l]) begin
      masked_run[l] = 0;
      errored_since_unmask[l] = 0;
    end
    spy_bursts.delete();
    foreach (spy_status_read[s]) begin
      spy_status_read[s] = SPY_ARMED;
      spy_state_now[s]   = SPY_ARMED;
      spy_entry_read[s]  = 0;
      spy_held_read[s]   = 0;
    end
  endfunction

  // FRAMES
  function automatic bit [15:0] raw_tower(amu_event ev, int eta, int phi);
    return ev.raw_rows[eta][phi/TOWERS_PER_LINK][TWR_W*(phi%TOWERS_PER_LINK)+:TWR_W];
  endfunction

  function automatic bit listed_near_wrap(amu_event ev, int eta);
    bit [31:0] words[$];
    for (int i = 0; i < TOP_N; i++) begin
      words.push_back(ev.jet_words[i]);
      words.push_back(ev.eg_words[i]);
    end
    foreach (words[i]) begin
      int phi = words[i][CAND_PHI_LSB+:PHI_W];
      if (words[i][CAND_ET_W-1:0] != 0 && words[i][CAND_ETA_LSB+:ETA_W] == eta &&
          (phi <= WIN_HALF || phi >= NUM_PHI - WIN_HALF - 1))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit saturated_beside_masked(amu_event ev, bit [31:0] word);
    int eta = word[CAND_ETA_LSB+:ETA_W];
    int phi = word[CAND_PHI_LSB+:PHI_W];
    int near_eta[4] = '{eta, eta, eta - 1, eta + 1};
    int near_phi[4] = '{(phi + 1) % NUM_PHI, (phi + NUM_PHI - 1) % NUM_PHI, phi, phi};
    bit [15:0] tower;
    if (!word[CAND_SAT_BIT] || ev.tower_et[eta][phi] != CAL_ET_MAX) return 0;
    foreach (near_eta[i]) begin
      if (near_eta[i] < 0 || near_eta[i] >= NUM_ROWS) continue;
      tower = raw_tower(ev, near_eta[i], near_phi[i]);
      if (ev.cfg.tower_mask[near_eta[i]][near_phi[i]] && tower[TWR_ET_LSB+:TWR_ET_W] != 0) return 1;
    end
    return 0;
  endfunction

  // A seed of the e/γ rule with a cluster above threshold and a hadronic code above EG_HAD_MAX
  function automatic bit eg_seed_vetoed(amu_event ev);
    amu_jet_finder finder = new();
    bit centre[NUM_PHI];
    bit [15:0] tower;
    longint cluster;
    for (int eta = 0; eta < NUM_ROWS; eta++)
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      tower = ev.cfg.tower_mask[eta][phi] ? '0 : raw_tower(ev, eta, phi);
      finder.et[eta][phi] = ev.tower_et[eta][phi];
      finder.sat[eta][phi] = (ev.tower_et[eta][phi] == CAL_ET_MAX);
      finder.had[eta][phi] = tower[TWR_HAD_LSB+:TWR_HAD_W];
    end
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      finder.row_condition(eta, EG_CLUSTER_HALF, centre);
      for (int phi = 0; phi < NUM_PHI; phi++) begin
        if (finder.had[eta][phi] <= ev.cfg.eg_had_max) continue;
        if (!finder.is_seed(eta, phi, centre[phi], ev.cfg.eg_seed_thr, EG_CLUSTER_HALF)) continue;
        cluster = finder.box(
            eta - EG_CLUSTER_HALF,
            eta + EG_CLUSTER_HALF,
            phi - EG_CLUSTER_HALF,
            phi + EG_CLUSTER_HALF
        );
        if (cluster >= longint'(ev.cfg.eg_cluster_thr) * 256 || finder.box_sat(
                eta - EG_CLUSTER_HALF,
                eta + EG_CLUSTER_HALF,
                phi - EG_CLUSTER_HALF,
                phi + EG_CLUSTER_HALF
            ))
          return 1;
      end
    end
    return 0;
  endfunction

  // Called by the sink for every frame compared with the model
  function automatic void cover_frame(amu_event ev);
    bit [63:0] header0 = frame_words[0][0];
    bit [31:0] number = header0[31:0];
    bit bank = header0[HDR0_BANK_BIT];
    bit [31:0] word;
    int slot;

    for (int eta = 0; eta < NUM_ROWS; eta++)
    if (ev.tower_et[eta][NUM_PHI-1] != 0 && ev.tower_et[eta][NUM_PHI-1] == ev.tower_et[eta][0] &&
          listed_near_wrap(
            ev, eta
        ))
      corner_cov.sample(COV_PLATEAU_WRAP);
    for (int i = 0; i < TOP_N; i++) begin
      if (saturated_beside_masked(
              ev, ev.jet_words[i]
          ) || saturated_beside_masked(
              ev, ev.eg_words[i]
          ))
        corner_cov.sample(COV_SATURATED_BESIDE_MASKED);
    end
    if (commit_at_tag.exists(number)) begin
      if (commit_at_tag[number] && link_drops.exists(
              number
          ) && (link_drops[number] & ev.errored) != 0)
        corner_cov.sample(COV_LINK_DROP_IN_COMMIT);
      commit_at_tag.delete(number);
    end
    if (link_drops.exists(number)) link_drops.delete(number);

    // bank of consecutive frames
    frames_since_restart = header0[HDR0_RESTART_BIT] ? 1 : frames_since_restart + 1;
    if (cover_frame_seen && number == cover_last_number + 1 && bank != cover_last_bank) begin
      bank_switch_cov.sample(COV_SWITCH_ADJACENT);
      if (frames_since_restart == 2) bank_switch_cov.sample(COV_SWITCH_SECOND_EVENT);
    end
    cover_frame_seen  = 1;
    cover_last_number = number;
    cover_last_bank   = bank;

    // links masked for the 16 frames of their recovery and then returned
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (ev.errored[l]) errored_since_unmask[l] = 1;
      if (ev.mask[l]) masked_run[l]++;
      else begin
        if (masked_run[l] >= LNK_RECOVER_FRAMES)
          link_return_cov.sample(
              errored_since_unmask[l] ? COV_RETURN_AFTER_ERROR : COV_RETURN_AFTER_LOCK);
        masked_run[l] = 0;
        errored_since_unmask[l] = 0;
      end
    end

    if (ev.jet_words[0] != 0) pileup_cov.sample(ev.cfg.pus_mode);
    for (int i = 0; i < TOP_N; i++)
    if (ev.eg_words[i][CAND_ET_W-1:0] != 0)
      eg_cov.sample(ev.eg_words[i][CAND_ISO_BIT] ? COV_EG_ISOLATED : COV_EG_NOT_ISOLATED);
    // the search stops at the first hit, to keep the sink fast
    if (!eg_vetoed_seen && eg_seed_vetoed(ev)) begin
      eg_vetoed_seen = 1;
      eg_cov.sample(COV_EG_VETOED);
    end

    cover_tau(ev);
    cover_lrj(ev);

    for (int i = 0; i < OFM_SUM_SLOTS; i++) begin
      slot = OFM_SUM_SLOT0 + i;
      word = frame_words[(slot%8)/2][OFM_HDR_WORDS+slot/8] >> (32 * (slot % 2));
      if (word[SUM_OVF_BIT]) sum_overflow_cov.sample(i);
    end
  endfunction

  // TAU
  function automatic longint tau_tower(amu_event ev, int eta, int phi);
    if (eta < 0 || eta >= NUM_ROWS) return 0;
    return ev.tower_et[eta][(phi%NUM_PHI+NUM_PHI)%NUM_PHI];
  endfunction

  // Strip sums N, S, E and W of the τ at (eta, phi)
  function automatic void tau_strips(amu_event ev, int eta, int phi, output longint strip[4]);
    foreach (strip[i]) strip[i] = 0;
    for (int d = -1; d <= 1; d++) begin
      strip[COV_STRIP_NORTH] += tau_tower(ev, eta + 2, phi + d);
      strip[COV_STRIP_SOUTH] += tau_tower(ev, eta - 2, phi + d);
      strip[COV_STRIP_EAST] += tau_tower(ev, eta + d, phi + 2);
      strip[COV_STRIP_WEST] += tau_tower(ev, eta + d, phi - 2);
    end
  endfunction

  // The only strip larger than the other three, or -1
  function automatic int tau_largest_strip(amu_event ev, int eta, int phi);
    longint strip[4];
    int largest = 0;
    tau_strips(ev, eta, phi, strip);
    for (int i = 1; i < 4; i++) if (strip[i] > strip[largest]) largest = i;
    for (int i = 0; i < 4; i++) if (i != largest && strip[i] == strip[largest]) return -1;
    return largest;
  endfunction

  // A tower of the core or strips that lies across the 71/0 wrap from the seed
  function automatic bit tau_across_wrap(amu_event ev, int eta, int phi);
    for (int d = -TAU_REACH; d <= TAU_REACH; d++) begin
      if (phi + d >= 0 && phi + d < NUM_PHI) continue;
      for (int e = -TAU_REACH; e <= TAU_REACH; e++)
        if (!(e * e == 4 && d * d == 4) && tau_tower(ev, eta + e, phi + d) != 0) return 1;
    end
    return 0;
  endfunction

  // A seed of the τ rule whose τ passes TAU_THR or is saturated, refused by TAU_HAD_MIN
  function automatic bit tau_seed_cut(amu_event ev);
    amu_jet_finder finder = new();
    bit centre[NUM_PHI];
    bit [15:0] tower;
    longint strip[4];
    longint widest;
    longint energy;
    if (ev.cfg.tau_had_min == 0) return 0;
    for (int eta = 0; eta < NUM_ROWS; eta++)
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      tower = ev.cfg.tower_mask[eta][phi] ? '0 : raw_tower(ev, eta, phi);
      finder.et[eta][phi] = ev.tower_et[eta][phi];
      finder.sat[eta][phi] = (ev.tower_et[eta][phi] == CAL_ET_MAX);
      finder.had[eta][phi] = tower[TWR_HAD_LSB+:TWR_HAD_W];
    end
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      finder.row_condition(eta, TAU_REACH, centre);
      for (int phi = 0; phi < NUM_PHI; phi++) begin
        if (finder.had[eta][phi] >= ev.cfg.tau_had_min) continue;
        if (!finder.is_seed(eta, phi, centre[phi], ev.cfg.tau_seed_thr, TAU_REACH)) continue;
        tau_strips(ev, eta, phi, strip);
        energy = finder.box(eta - 1, eta + 1, phi - 1, phi + 1);
        widest = strip[0];
        for (int i = 1; i < 4; i++) if (strip[i] > widest) widest = strip[i];
        energy += widest;
        if (energy >= longint'(ev.cfg.tau_thr) * 256 || finder.sat[eta][phi]) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit tau_table_differs(amu_bank_cfg a, amu_bank_cfg b);
    foreach (a.tau_iso[i, j]) if (a.tau_iso[i][j] != b.tau_iso[i][j]) return 1;
    return 0;
  endfunction

  // The listed τs of the model's event, and its τ table against the event before
  function automatic void cover_tau(amu_event ev);
    bit [31:0] word;
    int eta;
    int phi;
    int side;
    for (int i = 0; i < TOP_N; i++) begin
      word = ev.tau_words[i];
      if (word[CAND_ET_W-1:0] == 0) continue;
      eta = word[CAND_ETA_LSB+:ETA_W];
      phi = word[CAND_PHI_LSB+:PHI_W];
      tau_cov.sample(word[CAND_ISO_BIT] ? COV_TAU_ISOLATED : COV_TAU_NOT_ISOLATED);
      if (word[CAND_SAT_BIT]) tau_cov.sample(COV_TAU_SATURATED);
      else begin
        side = tau_largest_strip(ev, eta, phi);
        if (side >= 0) tau_strip_cov.sample(side);
      end
      if (tau_across_wrap(ev, eta, phi)) tau_cov.sample(COV_TAU_ACROSS_WRAP);
    end
    if (ev.tau_words[TOP_N-1] != 0) tau_cov.sample(COV_TAU_FULL_LIST);
    // the search stops at the first hit, to keep the sink fast
    if (!tau_cut_seen && tau_seed_cut(ev)) begin
      tau_cut_seen = 1;
      tau_cov.sample(COV_TAU_HADRONIC_CUT);
    end
    if (tau_frame_seen && ev.number == tau_last_number + 1 && ev.bank != tau_last_bank &&
        tau_table_differs(ev.cfg, tau_last_cfg))
      tau_cov.sample(COV_TAU_TABLE_SWITCH);
    tau_frame_seen = 1;
    tau_last_number = ev.number;
    tau_last_bank = ev.bank;
    tau_last_cfg = ev.cfg;
  endfunction

  // LARGE-RADIUS JETS
  function automatic longint lrj_block_et(amu_event ev, int r, int c);
    longint total = 0;
    if (r < 0 || r >= LRJ_BLOCK_ROWS) return 0;
    c = (c % LRJ_BLOCK_COLS + LRJ_BLOCK_COLS) % LRJ_BLOCK_COLS;
    for (int eta = 3 * r; eta < 3 * r + 3 && eta < NUM_ROWS; eta++)
      for (int phi = 3 * c; phi < 3 * c + 3; phi++) total += ev.tower_et[eta][phi];
    return total;
  endfunction

  // A saturated tower in the 15 x 15 towers around a jet's centre tower
  function automatic bit lrj_window_saturated(amu_event ev, int eta, int phi);
    for (int e = eta - 7; e <= eta + 7; e++) begin
      if (e < 0 || e >= NUM_ROWS) continue;
      for (int p = phi - 7; p <= phi + 7; p++)
        if (ev.tower_et[e][(p%NUM_PHI+NUM_PHI)%NUM_PHI] == CAL_ET_MAX) return 1;
    end
    return 0;
  endfunction

  // The listed large-radius jets of the checked frame, the model's towers
  // behind them, and the bank thresholds against the event before
  function automatic void cover_lrj(amu_event ev);
    bit [31:0] words[TOP_N];
    bit [31:0] thresholds = '0;
    int slot;
    int eta;
    int column;
    for (int i = 0; i < TOP_N; i++) begin
      slot = OFM_LRJ_SLOT0 + i;
      words[i] = frame_words[(slot%8)/2][OFM_HDR_WORDS+slot/8] >> (32 * (slot % 2));
    end
    foreach (words[i]) begin
      if (words[i][CAND_ET_W-1:0] == 0) continue;
      eta = words[i][CAND_ETA_LSB+:ETA_W];
      if (eta == 1) lrj_cov.sample(COV_LRJ_FIRST_ROW);
      if (eta == 3 * (LRJ_BLOCK_ROWS - 1) + 1) lrj_cov.sample(COV_LRJ_LAST_ROW);
      if (lrj_window_saturated(ev, eta, words[i][CAND_PHI_LSB+:PHI_W])) begin
        if (words[i][CAND_SAT_BIT]) lrj_cov.sample(COV_LRJ_SATURATED);
      end else if (words[i][CAND_ET_W-1:0] == 'hFFFF) lrj_cov.sample(COV_LRJ_CLAMP);
    end
    if (words[TOP_N-1] != 0) lrj_cov.sample(COV_LRJ_FULL_LIST);
    for (int r = 0; r < LRJ_BLOCK_ROWS; r++) begin
      if (lrj_block_et(ev, r, LRJ_BLOCK_COLS - 1) == 0 ||
          lrj_block_et(ev, r, LRJ_BLOCK_COLS - 1) != lrj_block_et(ev, r, 0))
        continue;
      foreach (words[i]) begin
        column = words[i][CAND_PHI_LSB+:PHI_W] / 3;
        if (words[i][CAND_ET_W-1:0] != 0 && words[i][CAND_ETA_LSB+:ETA_W] == 3 * r + 1 &&
            (column <= 2 || column >= LRJ_BLOCK_COLS - 3))
          lrj_cov.sample(COV_LRJ_PLATEAU_WRAP);
      end
    end

    if (lrj_thresholds_at_tag.exists(ev.number)) begin
      thresholds = lrj_thresholds_at_tag[ev.number];
      lrj_thresholds_at_tag.delete(ev.number);
    end
    if (lrj_frame_seen && ev.number == lrj_last_number + 1 && ev.bank != lrj_last_bank &&
        thresholds != lrj_last_thresholds)
      lrj_cov.sample(COV_LRJ_THRESHOLD_SWITCH);
    lrj_frame_seen = 1;
    lrj_last_number = ev.number;
    lrj_last_bank = ev.bank;
    lrj_last_thresholds = thresholds;
  endfunction

  // CYCLE STEP
  function automatic void cover_before_tick();
    commit_state_before = model.commit_state;
  endfunction

  function automatic void cover_after_tick(longint c);
    bit [31:0] seed_thr;
    bit [31:0] lrj_thr;
    foreach (model.flight[i])
    if (model.flight[i].tag_cycle == c && !model.flight[i].predicted)
      commit_at_tag[model.flight[i].number] = (commit_state_before != COMMIT_IDLE);
    // thresholds of the event's bank, taken at its tag
    foreach (model.flight[i])
    if (model.flight[i].tag_cycle == c) begin
      seed_thr = model.bank[model.flight[i].bank].get('h30);
      lrj_thr = model.bank[model.flight[i].bank].get('h34);
      lrj_thresholds_at_tag[model.flight[i].number] = {lrj_thr[15:0], 2'b00, seed_thr[13:0]};
    end
  endfunction

  function automatic void cover_timing();
    if (!tmg_resync || !model.sweep_done) return;
    if (model.commit_state == COMMIT_CHECKING) corner_cov.sample(COV_RESYNC_COMMIT_CHECKING);
    if (model.commit_state == COMMIT_ARMED) corner_cov.sample(COV_RESYNC_COMMIT_ARMED);
  endfunction

  // A COMMIT accepted for an event that is tagged and whose frame is still to come
  function automatic bit commit_names_flight(bit [15:0] address, bit [31:0] number);
    if (address != reg_address("COMMIT")) return 0;
    foreach (model.flight[i])
    if (model.flight[i].number == number && !model.flight[i].predicted) return 1;
    return 0;
  endfunction

  function automatic void cover_host_write(bit [15:0] address, bit [31:0] data);
    if (address != dbg_address("SPY_CTRL")) return;
    if (data[SPY_CTRL_FREEZE_INPUT]) spy_state_now[0] = SPY_FREEZING;
    if (data[SPY_CTRL_FREEZE_FRAME]) spy_state_now[1] = SPY_FREEZING;
    if (data[SPY_CTRL_REARM_INPUT]) spy_state_now[0] = SPY_ARMED;
    if (data[SPY_CTRL_REARM_FRAME]) spy_state_now[1] = SPY_ARMED;
  endfunction

  // Host and bridge reads that the monitor or the bridge check compared
  function automatic void cover_host_read(bit [15:0] address, bit [31:0] data, bit [1:0] resp);
    int which;
    if (resp != RESP_OKAY) return;
    if (address == dbg_address("ISPY_STATUS")) which = 0;
    else if (address == dbg_address("FSPY_STATUS")) which = 1;
    else return;
    if (data[1:0] == SPY_FROZEN)
      spy_freeze_cov.sample(
          which == 0 ? (data[SPY_STATUS_LANE_BIT] ? COV_INPUT_BY_LANE
                                                                   : COV_INPUT_BY_SPY_CTRL)
                                     : (data[SPY_STATUS_LANE_BIT] ? COV_FRAME_BY_LANE
                                                                   : COV_FRAME_BY_SPY_CTRL));
    if (data[1:0] == SPY_ARMED && spy_status_read[which] == SPY_FROZEN)
      spy_freeze_cov.sample(which == 0 ? COV_INPUT_REARM : COV_FRAME_REARM);
    spy_status_read[which] = data[1:0];
    spy_state_now[which]   = data[1:0];
    spy_entry_read[which]  = data[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W];
    spy_held_read[which]   = data[SPY_STATUS_HELD_LSB+:6];
  endfunction

  // SPY PORT
  // The bin of a beat outside the map, or COV_SPY_IN_MAP
  function automatic int spy_map_gap(bit [19:0] address, output int which, output int entry);
    int offset;
    int word;
    int link;
    if (address < SPY_FRAME_BASE) begin
      which  = 0;
      entry  = address / SPY_IN_ENTRY_BYTES;
      offset = address % SPY_IN_ENTRY_BYTES;
      if (offset >= SPY_IN_RECORD_OFFSET)
        return ((offset - SPY_IN_RECORD_OFFSET) / 8 < SPY_REC_WORDS) ? COV_SPY_IN_MAP
                                                                      : COV_SPY_RECORD_GAP;
      if (offset / SPY_IN_ROW_BYTES >= NUM_ROWS) return COV_SPY_BEYOND_ROWS;
      return ((offset % SPY_IN_ROW_BYTES) / 8 < SPY_IN_ROW_WORDS) ? COV_SPY_IN_MAP
                                                                  : COV_SPY_ROW_GAP;
    end
    which = 1;
    if (frame_spy_decode(address, entry, word, link)) return COV_SPY_IN_MAP;
    return (entry < 0) ? COV_SPY_OUTSIDE_MAP : COV_SPY_FRAME_GAP;
  endfunction

  function automatic void cover_spy_beat(int index, bit [1:0] resp);
    bit [19:0] address = spy_bursts[index].address + 20'(8 * spy_bursts[index].taken);
    int which;
    int entry;
    int gap = spy_map_gap(address, which, entry);
    if (resp == AXI_OKAY) begin
      if (gap == COV_SPY_IN_MAP) spy_bursts[index].okay_seen[which] = 1'b1;
      return;
    end
    if (gap != COV_SPY_IN_MAP) spy_slverr_cov.sample(gap);
    else if (spy_bursts[index].okay_seen[which]) spy_slverr_cov.sample(COV_SPY_AFTER_REARM);
    else if (spy_state_now[which] != SPY_FROZEN) spy_slverr_cov.sample(COV_SPY_NOT_FROZEN);
    else if ((spy_entry_read[which] - entry + SPY_ENTRIES) % SPY_ENTRIES >= spy_held_read[which])
      spy_slverr_cov.sample(COV_SPY_EMPTY_ENTRY);
  endfunction

  function automatic void cover_spy_port();
    spy_burst_t burst;
    int index = -1;
    if (spy.arvalid === 1'b1 && spy.arready === 1'b1) begin
      burst.id = spy.arid;
      burst.address = {spy.araddr[19:3], 3'b000};
      burst.beats = int'(spy.arlen) + 1;
      burst.taken = 0;
      burst.okay_seen = '0;
      spy_bursts.push_back(burst);
    end
    if (spy.rvalid === 1'b1 && spy.rready === 1'b1) begin
      foreach (spy_bursts[i]) if (index < 0 && spy_bursts[i].id == spy.rid) index = i;
      if (index >= 0) begin
        cover_spy_beat(index, spy.rresp);
        spy_bursts[index].taken++;
        if (spy_bursts[index].taken == spy_bursts[index].beats) spy_bursts.delete(index);
      end
    end
    if (spy.bvalid === 1'b1 && spy.bready === 1'b1 && spy.bresp == AXI_SLVERR)
      spy_slverr_cov.sample(COV_SPY_WRITE_BURST);
  endfunction

  // Every cycle, in reset as well
  function automatic void cover_cycle();
    if (!rst_n) begin
      if (cover_rst_last && bridge_open) bridge_meet_cov.sample(COV_MEET_CORE_RESET);
      spy_bursts.delete();
    end else begin
      if (bridge_open && ((axil_awvalid && axil_awready) || (axil_wvalid && axil_wready) ||
                          (axil_arvalid && axil_arready)))
        bridge_meet_cov.sample(COV_MEET_HOST);
      cover_spy_port();
    end
    if (bridge_open && dbg_disable && !dbg_disable_last) bridge_meet_cov.sample(COV_MEET_DISABLE);
    cover_rst_last   = rst_n;
    dbg_disable_last = dbg_disable;
  endfunction

  // HOOKS OF THE TESTS AND MODELS
  function automatic void cover_link_drop(bit [31:0] number, int link);
    if (!link_drops.exists(number)) link_drops[number] = '0;
    link_drops[number][link] = 1'b1;
  endfunction

  function automatic void cover_bridge(bit open);
    bridge_open = open;
  endfunction

  function automatic void cover_tck_reset();
    if (bridge_open) bridge_meet_cov.sample(COV_MEET_TCK_RESET);
    bridge_open = 0;
  endfunction

  function automatic void cover_route(int lane, int target);
    route_cov.sample(lane, target);
  endfunction

  // direction 0 sent by the chip, 1 received from the remote
  function automatic void cover_port(bit point_to_point, bit received);
    port_cov.sample(point_to_point ? COV_PORT_POINT_TO_POINT : COV_PORT_WIRE_OR,
                    received ? COV_PORT_RECEIVE : COV_PORT_SEND);
  endfunction

  function automatic void cover_commit_in_flight();
    corner_cov.sample(COV_COMMIT_IN_FLIGHT);
  endfunction

  function automatic void cover_tap(bit [DBG_IR_W-1:0] instruction);
    tap_cov.sample(instruction);
  endfunction
