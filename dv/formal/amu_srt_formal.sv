// Formal harness of amu_srt against a declarative top-N reference

module amu_srt_formal #(
    parameter integer SLOTS      = 4,
    parameter integer LIST_N     = 2,
    parameter integer ET_FREE    = 3,  // low ET bits left free
    parameter integer PHI_FREE   = 2,
    parameter integer ROWS_MAX   = 4,
    parameter integer PINNED     = 1,  // fixed event schedule, see below
    parameter integer FIRST_ROWS = 0,  // rows of the first event, 0 for any
    parameter integer ROW_GAP_MAX = 0  // idle cycles allowed between rows of an event
) (
    input wire                      clk_i,
    // free stimulus
    input wire                      row_valid,
    input wire                      row_first,
    input wire                      row_last,
    input wire [ SLOTS*ET_FREE-1:0] free_et,
    input wire [SLOTS*PHI_FREE-1:0] free_phi,
    input wire [       SLOTS*2-1:0] free_flags  // saturated, isolated
);

  `include "amu_defs.vh"

  localparam integer IDLE_MIN = 14;
  localparam integer CANDS = ROWS_MAX * SLOTS;
  localparam integer ROW_W = SLOTS * CAND_W;
  localparam integer LIST_W = LIST_N * CAND_W;
  localparam integer ROW_IDX_W = $clog2(ROWS_MAX);
  localparam integer IDLE_W = $clog2(IDLE_MIN + 1);
  localparam integer POS_W = ETA_W + PHI_W;
  localparam integer ROW_GAP_W = $clog2(ROW_GAP_MAX + 2);

  function automatic [SRT_KEY_W-1:0] cand_key;
    input [CAND_W-1:0] cand;
    begin
      cand_key = {
        cand[CAND_ET_LSB+:CAND_ET_W], ~cand[CAND_ETA_LSB+:ETA_W], ~cand[CAND_PHI_LSB+:PHI_W]
      };
    end
  endfunction

  function automatic [POS_W-1:0] cand_pos;
    input [CAND_W-1:0] cand;
    begin
      cand_pos = {cand[CAND_ETA_LSB+:ETA_W], cand[CAND_PHI_LSB+:PHI_W]};
    end
  endfunction

  // RESET
  reg started_q = 1'b0;
  wire rst_n = started_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // EVENT FRAMING
  reg                 in_event_q = 1'b0;  // first row seen, last not yet
  reg [ROW_IDX_W-1:0] row_index_q = {ROW_IDX_W{1'b0}};  // index of the next row
  reg [   IDLE_W-1:0] idle_q = IDLE_MIN[IDLE_W-1:0];  // saturating
  reg                 event_seen_q = 1'b0;
  reg [   IDLE_W-1:0] idle_gap_q = {IDLE_W{1'b0}};  // idle cycles since the last row, not saturating
  reg                 first_done_q = 1'b0;  // the first event has ended
  reg [ ROW_GAP_W-1:0] row_gap_q = {ROW_GAP_W{1'b0}};  // idle cycles since the last row of this event
  wire                row_opens = row_valid & row_first;
  wire                row_ends = row_valid & row_last;
  wire [ROW_IDX_W-1:0] row_index = row_opens ? {ROW_IDX_W{1'b0}} : row_index_q;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      in_event_q  <= 1'b0;
      row_index_q <= {ROW_IDX_W{1'b0}};
      idle_q      <= IDLE_MIN[IDLE_W-1:0];
    end else begin
      event_seen_q <= event_seen_q | row_valid;
      first_done_q <= first_done_q | (row_valid & row_last);
      idle_gap_q   <= row_valid ? {IDLE_W{1'b0}} : idle_gap_q + 1'b1;
      row_gap_q    <= row_valid || !in_event_q ? {ROW_GAP_W{1'b0}} : row_gap_q + 1'b1;
      if (row_valid) begin
        in_event_q  <= ~row_last;
        row_index_q <= row_index + 1'b1;
        idle_q      <= {IDLE_W{1'b0}};
      end else if (idle_q != IDLE_MIN[IDLE_W-1:0]) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always @* begin
    if (!rst_n) assume (!row_valid);
    if (in_event_q) assume (!(row_valid && row_first));
    if (in_event_q && row_gap_q == ROW_GAP_MAX[ROW_GAP_W-1:0]) assume (row_valid);
    if (!in_event_q && row_valid) assume (row_first && idle_q == IDLE_MIN[IDLE_W-1:0]);

    // A pinned schedule keeps the proof short: the first event starts in the
    // cycle after reset and every later one after exactly IDLE_MIN idle cycles.
    if (PINNED != 0 && rst_n && !in_event_q && !event_seen_q) assume (row_valid);
    if (PINNED != 0 && rst_n && !in_event_q && event_seen_q
        && idle_gap_q == IDLE_MIN[IDLE_W-1:0]) begin
      assume (row_valid);
    end
    if (row_valid && row_index == 0) assume (!row_last);
    if (row_valid && row_index == ROWS_MAX - 1) assume (row_last);

    // A job may fix the length of the first event, so that the lengths can
    // be proved in parallel.
    if (FIRST_ROWS != 0 && row_valid && !first_done_q) begin
      assume (row_last == (row_index == FIRST_ROWS - 1));
    end
  end

  // CANDIDATE WORDS
  // Every candidate of a row carries the row's η
  reg  [ROW_W-1:0] row_cand;
  integer slot;

  always @* begin
    row_cand = {ROW_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      row_cand[slot*CAND_W+CAND_ET_LSB+:ET_FREE]  = free_et[slot*ET_FREE+:ET_FREE];
      row_cand[slot*CAND_W+CAND_ETA_LSB+:ROW_IDX_W] = row_index;
      row_cand[slot*CAND_W+CAND_PHI_LSB+:PHI_FREE] = free_phi[slot*PHI_FREE+:PHI_FREE];
      row_cand[slot*CAND_W+CAND_SAT_BIT]           = free_flags[slot*2];
      row_cand[slot*CAND_W+CAND_ISO_BIT]           = free_flags[slot*2+1];
    end
  end

  // DESIGN
  wire              list_valid;
  wire [LIST_W-1:0] list;

  amu_srt #(
      .SLOTS (SLOTS),
      .LIST_N(LIST_N)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .row_valid_i (row_valid),
      .row_first_i (row_first),
      .row_last_i  (row_last),
      .row_cand_i  (row_cand),
      .list_valid_o(list_valid),
      .list_o      (list)
  );

  // EVENT STORE
  reg  [CANDS*CAND_W-1:0] store_q;
  reg  [       CANDS-1:0] held_q = {CANDS{1'b0}};  // slot holds a non-zero candidate
  reg                     ref_ready_q = 1'b0;  // last row taken, next event not begun
  wire [       CANDS-1:0] held_now = row_opens ? {CANDS{1'b0}} : held_q;
  integer                 cand;
  integer                 other;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      held_q      <= {CANDS{1'b0}};
      ref_ready_q <= 1'b0;
    end else if (row_valid) begin
      held_q <= held_now;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        store_q[(row_index*SLOTS+slot)*CAND_W+:CAND_W] <= row_cand[slot*CAND_W+:CAND_W];
        held_q[row_index*SLOTS+slot] <= row_cand[slot*CAND_W+CAND_ET_LSB+:CAND_ET_W] != 0;
      end
      ref_ready_q <= row_last;
    end
  end

  // One candidate per position in a row
  always @* begin
    if (row_valid) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (row_cand[slot*CAND_W+CAND_ET_LSB+:CAND_ET_W] != 0) begin
          for (other = 0; other < slot; other = other + 1) begin
            if (row_cand[other*CAND_W+CAND_ET_LSB+:CAND_ET_W] != 0) begin
              assume (cand_pos(row_cand[slot*CAND_W+:CAND_W])
                  != cand_pos(row_cand[other*CAND_W+:CAND_W]));
            end
          end
        end
      end
    end
  end

  // TOP-N RULES
  // A list is the event's top LIST_N when every entry is a held candidate,
  // entries fall strictly in key order with empty entries last, no entry
  // repeats, and each held candidate left out ranks below a full list.
  reg  [LIST_N-1:0] entry_foreign;  // non-zero and not a held candidate
  reg  [LIST_N-1:0] entry_repeated;
  reg  [LIST_N-1:0] entry_order_bad;
  reg  [ CANDS-1:0] cand_lost;  // held, not listed, and not beaten by a full list
  reg               found;
  wire [CAND_W-1:0] list_bottom = list[(LIST_N-1)*CAND_W+:CAND_W];
  integer           entry;

  always @* begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      found = 1'b0;
      for (entry = 0; entry < LIST_N; entry = entry + 1) begin
        if (list[entry*CAND_W+:CAND_W] == store_q[cand*CAND_W+:CAND_W]) begin
          found = 1'b1;
        end
      end
      cand_lost[cand] = held_q[cand] && !found && (list_bottom == 0
          || cand_key(store_q[cand*CAND_W+:CAND_W]) >= cand_key(list_bottom));
    end
    for (entry = 0; entry < LIST_N; entry = entry + 1) begin
      found = 1'b0;
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        if (held_q[cand] && store_q[cand*CAND_W+:CAND_W] == list[entry*CAND_W+:CAND_W]) begin
          found = 1'b1;
        end
      end
      entry_foreign[entry] = list[entry*CAND_W+:CAND_W] != 0 && !found;
      entry_repeated[entry] = 1'b0;
      entry_order_bad[entry] = 1'b0;
      for (other = 0; other < entry; other = other + 1) begin
        if (list[entry*CAND_W+:CAND_W] != 0
            && list[other*CAND_W+:CAND_W] == list[entry*CAND_W+:CAND_W]) begin
          entry_repeated[entry] = 1'b1;
        end
      end
      if (entry > 0 && list[entry*CAND_W+:CAND_W] != 0) begin
        entry_order_bad[entry] = list[(entry-1)*CAND_W+:CAND_W] == 0
            || cand_key(list[(entry-1)*CAND_W+:CAND_W]) <= cand_key(list[entry*CAND_W+:CAND_W]);
      end
    end
  end

  // LIST TIMING SHADOW
  reg [SRT_DLY-1:0] last_pipe_q = {SRT_DLY{1'b0}};
  reg               list_seen_q = 1'b0;
  reg [ LIST_W-1:0] list_prev_q;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      last_pipe_q <= {SRT_DLY{1'b0}};
      list_seen_q <= 1'b0;
    end else begin
      last_pipe_q <= {last_pipe_q[SRT_DLY-2:0], row_ends};
      list_seen_q <= list_seen_q | list_valid;
    end
    list_prev_q <= list;
  end

  // PROPERTIES
  always @* begin
    if (rst_n) begin
      p_valid_timing : assert (list_valid == last_pipe_q[SRT_DLY-1]);
      if (list_valid) begin
        p_list_ready : assert (ref_ready_q);
        p_list_members : assert (entry_foreign == 0);
        p_list_unique : assert (entry_repeated == 0);
        p_list_order : assert (entry_order_bad == 0);
        p_list_complete : assert (cand_lost == 0);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && list_seen_q && !list_valid) begin
      p_list_held : assert (list == list_prev_q);
    end
  end

endmodule
