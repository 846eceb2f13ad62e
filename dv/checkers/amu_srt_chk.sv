// Assertions on the row protocol and the lists of amu_srt

module amu_srt_chk #(
    parameter int SLOTS  = 18,
    parameter int LIST_N = 12
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 row_valid_i,
    input logic                 row_first_i,
    input logic                 row_last_i,
    input logic [ SLOTS*32-1:0] row_cand_i,
    input logic                 list_valid_o,
    input logic [LIST_N*32-1:0] list_o
);

  `include "amu_defs.vh"

  localparam int IDLE_MIN = 14;  // idle cycles between events
  localparam int IDLE_W = $clog2(IDLE_MIN + 1);
  localparam int POS_W = ETA_W + PHI_W;
  localparam int ROW_FIELDS_W = SLOTS * CAND_W + 2;

  // The low key bits hold the position
  function automatic logic [SRT_KEY_W-1:0] cand_key(logic [CAND_FLAG_LSB-1:0] cand);
    return {cand[CAND_ET_LSB+:CAND_ET_W], ~cand[CAND_ETA_LSB+:ETA_W], ~cand[CAND_PHI_LSB+:PHI_W]};
  endfunction

  // LIST SHAPE
  logic [SRT_KEY_W-1:0] key                                                     [LIST_N];
  logic [   LIST_N-1:0] filled;
  logic [   LIST_N-1:0] no_et;  // entry in use with zero ET
  logic [   LIST_N-1:0] misordered;  // entry in use below an empty or lower one
  logic [   LIST_N-1:0] repeated;  // same position as an entry above it

  always_comb begin
    for (int entry = 0; entry < LIST_N; entry++) begin
      logic [CAND_W-1:0] cand;
      cand = list_o[entry*CAND_W+:CAND_W];
      key[entry] = cand_key(cand[CAND_FLAG_LSB-1:0]);
      filled[entry] = cand != '0;
      no_et[entry] = filled[entry] && cand[CAND_ET_LSB+:CAND_ET_W] == '0;
      misordered[entry] = 1'b0;
      repeated[entry] = 1'b0;
      if (entry > 0 && filled[entry]) begin
        misordered[entry] = !filled[entry-1] || key[entry-1] <= key[entry];
        for (int above = 0; above < entry; above++) begin
          if (filled[above] && key[above][POS_W-1:0] == key[entry][POS_W-1:0]) begin
            repeated[entry] = 1'b1;
          end
        end
      end
    end
  end

  // ROW PROTOCOL
  logic                    in_reset;
  logic                    row_ends;
  logic                    row_opens;
  logic [ROW_FIELDS_W-1:0] row_fields;
  logic [      IDLE_W-1:0] idle_q;  // idle cycles since the last row, saturating
  logic                    idle_done;
  logic                    list_seen_q;
  logic                    list_settled;  // a list has been given and none is due now
  logic                    event_open_q;  // first row seen, last row not yet

  assign in_reset     = !rst_ni;
  assign row_ends     = row_valid_i && row_last_i;
  assign row_opens    = row_valid_i && row_first_i;
  assign row_fields   = {row_first_i, row_last_i, row_cand_i};
  assign idle_done    = idle_q == IDLE_W'(IDLE_MIN);
  assign list_settled = list_seen_q && !list_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q       <= IDLE_W'(IDLE_MIN);
      list_seen_q  <= 1'b0;
      event_open_q <= 1'b0;
    end else begin
      if (row_valid_i) begin
        event_open_q <= !row_last_i;
      end
      if (row_valid_i) begin
        idle_q <= '0;
      end else if (!idle_done) begin
        idle_q <= idle_q + 1'b1;
      end
      if (list_valid_o) begin
        list_seen_q <= 1'b1;
      end
    end
  end

  a_row_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(row_valid_i))
  else $error("amu_srt: row_valid_i unknown");

  a_row_known :
  assert property (@(posedge clk_i) disable iff (in_reset) row_valid_i |-> !$isunknown(row_fields))
  else $error("amu_srt: unknown row input");

  // Rows of an event may have idle cycles between them. An event may also
  // end without its last row (a resync upstream), and the next first row,
  // after the idle gap, starts over.
  a_row_in_event :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i && !row_first_i |-> event_open_q)
  else $error("amu_srt: row outside an event is not marked first");

  a_idle_gap :
  assert property (@(posedge clk_i) disable iff (in_reset) row_opens |-> idle_done)
  else $error("amu_srt: fewer than %0d idle cycles before an event", IDLE_MIN);

  // LIST TIMING
  a_list_after_last :
  assert property (@(posedge clk_i) disable iff (in_reset) row_ends |-> ##SRT_DLY list_valid_o)
  else $error("amu_srt: no list %0d cycles after the last row", SRT_DLY);

  a_list_needs_last :
  assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> $past(
      row_ends, SRT_DLY
  ))
  else $error("amu_srt: list without a last row %0d cycles before", SRT_DLY);

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(list_valid_o))
  else $error("amu_srt: list_valid_o unknown");

  a_list_known :
  assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> !$isunknown(list_o))
  else $error("amu_srt: list unknown");

  a_list_held :
  assert property (@(posedge clk_i) disable iff (in_reset) list_settled |-> $stable(list_o))
  else $error("amu_srt: list changed between list pulses");

  // EVENT STORE
  // The rows of the current event are kept until its list is judged. The
  // idle gap is longer than SRT_DLY, so the next event cannot overwrite them
  // first.
  localparam int STORE_N = NUM_ROWS * SLOTS;
  localparam int ROWS_W = $clog2(NUM_ROWS + 1);

  logic [CAND_W-1:0] store_q[STORE_N];
  logic [ROWS_W-1:0] rows_q;  // rows of the current event held
  logic [ROWS_W-1:0] row_index;
  logic              row_fits;

  assign row_index = row_opens ? '0 : rows_q;
  assign row_fits  = row_index < ROWS_W'(NUM_ROWS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (row_valid_i && row_fits) begin
      rows_q <= row_index + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i && row_fits) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        store_q[int'(row_index)*SLOTS+slot] <= row_cand_i[slot*CAND_W+:CAND_W];
      end
    end
  end

  a_event_fits :
  assert property (@(posedge clk_i) disable iff (in_reset) row_valid_i |-> row_fits)
  else $error("amu_srt: event longer than %0d rows", NUM_ROWS);

  // MEMBERSHIP AND COMPLETENESS
  // Only non-zero ET candidates of the held rows count. A candidate is left
  // out when no entry equals its word, and it is lost unless a full list
  // ends in an entry that ranks above it.
  logic [  LIST_N-1:0] foreign;  // non-zero entry that is no candidate of the event
  logic                lost;
  int                  lost_index;
  logic [  CAND_W-1:0] bottom;

  assign bottom = list_o[(LIST_N-1)*CAND_W+:CAND_W];

  always_comb begin
    logic found;
    logic listed;
    foreign    = '0;
    lost       = 1'b0;
    lost_index = 0;
    found      = 1'b0;
    listed     = 1'b0;
    if (list_valid_o) begin
      for (int entry = 0; entry < LIST_N; entry++) begin
        found = 1'b0;
        for (int cand = 0; cand < int'(rows_q) * SLOTS; cand++) begin
          if (store_q[cand][CAND_ET_LSB+:CAND_ET_W] != '0
              && store_q[cand] == list_o[entry*CAND_W+:CAND_W]) begin
            found = 1'b1;
          end
        end
        foreign[entry] = list_o[entry*CAND_W+:CAND_W] != '0 && !found;
      end
      for (int cand = 0; cand < int'(rows_q) * SLOTS; cand++) begin
        if (store_q[cand][CAND_ET_LSB+:CAND_ET_W] != '0) begin
          listed = 1'b0;
          for (int entry = 0; entry < LIST_N; entry++) begin
            if (store_q[cand] == list_o[entry*CAND_W+:CAND_W]) listed = 1'b1;
          end
          if (!listed && (bottom == '0 || cand_key(
                  store_q[cand][CAND_FLAG_LSB-1:0]
              ) >= cand_key(
                  bottom[CAND_FLAG_LSB-1:0]
              ))) begin
            if (!lost) lost_index = cand;
            lost = 1'b1;
          end
        end
      end
    end
  end

  a_list_complete :
  assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> !lost)
  else
    $error(
        "amu_srt: candidate %0d of the event (row %0d) left out of the list but not below it",
        $sampled(
            lost_index
        ),
        $sampled(
            lost_index
        ) / SLOTS
    );

  // LIST CONTENT
  for (genvar entry = 0; entry < LIST_N; entry++) begin : g_entry
    a_entry_member :
    assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> !foreign[entry])
    else $error("amu_srt: entry %0d is not a candidate of the current event", entry);

    a_entry_et :
    assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> !no_et[entry])
    else $error("amu_srt: entry %0d has zero ET but is not empty", entry);

    a_entry_order :
    assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> !misordered[entry])
    else $error("amu_srt: entry %0d out of key order", entry);

    a_entry_unique :
    assert property (@(posedge clk_i) disable iff (in_reset) list_valid_o |-> !repeated[entry])
    else $error("amu_srt: entry %0d repeats the position of an entry above it", entry);
  end

endmodule
