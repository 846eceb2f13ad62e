// Assertions on one spy buffer of amu_dbg: freeze state, entry count and single-port RAM use
module amu_dbg_spy_chk #(
    parameter int ADDR_W = 9,
    parameter int DATA_W = 64
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              ram_write,
    input logic              ram_read,
    input logic [       1:0] state_q,
    input logic [       5:0] held_q,
    input logic [      31:0] valid_q,
    input logic              open_i,
    input logic [      31:0] open_num_i,
    input logic              close_i,
    input logic              rearm_i,
    input logic              record_o,
    input logic              open_record_i,
    input logic              closing_i,
    input logic              readable_o,
    input logic [       4:0] stopped_entry_i,  // status entry field
    input logic [      31:0] event_i,
    input logic [       4:0] write_entry_i,
    input logic [       4:0] read_entry_i,
    input logic              rec_read_i,
    input logic [       4:0] rec_entry_i,
    input logic [ADDR_W-1:0] read_addr_i,
    input logic              stage_write_q,
    input logic [ADDR_W-1:0] stage_addr_q,
    input logic [DATA_W-1:0] stage_wdata_q,
    input logic [       4:0] stage_entry_i,    // entry of stage_addr_q
    input logic              port_en_q,
    input logic              port_we_q,
    input logic [ADDR_W-1:0] port_addr_q,
    input logic [DATA_W-1:0] port_wdata_q
);

  localparam logic [1:0] SPY_ARMED = 2'd0;
  localparam logic [1:0] SPY_FROZEN = 2'd2;
  localparam int ENTRIES = 32;

  logic in_reset;
  assign in_reset = !rst_ni;

  a_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(
      {ram_write, ram_read, state_q, held_q, valid_q, record_o}
  ))
  else $error("amu_dbg: spy control unknown");

  a_state_code :
  assert property (@(posedge clk_i) disable iff (in_reset) state_q != 2'd3)
  else $error("amu_dbg: spy state out of range");

  a_single_port :
  assert property (@(posedge clk_i) disable iff (in_reset) !(ram_write && ram_read))
  else $error("amu_dbg: spy RAM read and written in one cycle");

  a_held_count :
  assert property (@(posedge clk_i) disable iff (in_reset) int'(held_q) == $countones(valid_q))
  else $error("amu_dbg: entries held differs from the valid entries");

  a_held_range :
  assert property (@(posedge clk_i) disable iff (in_reset) held_q <= ENTRIES)
  else $error("amu_dbg: more entries held than the spy has");

  a_events_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) open_i |-> !record_o)
  else $error("amu_dbg: spy event opened while another was open");

  a_rearm :
  assert property (@(posedge clk_i) disable iff (in_reset) rearm_i |=> state_q == SPY_ARMED)
  else $error("amu_dbg: re-arm did not arm the spy");

  a_frozen_stays :
  assert property (@(posedge clk_i) disable iff (in_reset)
      state_q == SPY_FROZEN && !rearm_i |=> state_q == SPY_FROZEN)
  else $error("amu_dbg: frozen spy left the frozen state without a re-arm");

  // ENTRY MODEL
  // Events take the entries in turn from entry 0. An entry holds a complete
  // event from the second cycle after the close of an event still recorded,
  // until another event opens into it. A close in the cycle the spy stops is
  // abandoned.
  logic frozen;
  logic [4:0] model_next_q;
  logic [4:0] model_entry_q;
  logic model_recording_q;
  logic model_closing_q;
  logic [ENTRIES-1:0] model_complete_q;
  logic [4:0] model_latest_q;  // entry of the latest complete event
  logic [31:0] model_number_q[ENTRIES];
  assign frozen = state_q == SPY_FROZEN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_next_q      <= '0;
      model_entry_q     <= '0;
      model_recording_q <= 1'b0;
      model_closing_q   <= 1'b0;
      model_complete_q  <= '0;
      model_latest_q    <= '0;
    end else begin
      model_closing_q <= close_i && model_recording_q && !frozen;
      if (open_i && !frozen) begin
        model_next_q <= model_next_q + 1'b1;
        model_entry_q <= model_next_q;
        model_recording_q <= 1'b1;
        model_complete_q[model_next_q] <= 1'b0;
        model_number_q[model_next_q] <= open_num_i;
      end else if (close_i || frozen) begin
        model_recording_q <= 1'b0;
      end
      if (model_closing_q && !frozen) begin
        model_complete_q[model_entry_q] <= 1'b1;
        model_latest_q <= model_entry_q;
      end
    end
  end

  // FROZEN ENTRIES AND READS
  a_entry_complete :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_q == model_complete_q)
  else $error("amu_dbg: spy entries holding a complete event differ from the entry model");

  // A frozen spy stops on the latest complete event or on the one recorded
  // just before it, never on an abandoned entry. With no entry held there is
  // no such event.
  a_stop_complete :
  assert property (@(posedge clk_i) disable iff (in_reset)
      frozen && held_q != 0 |-> valid_q[stopped_entry_i]
      && event_i == model_number_q[stopped_entry_i])
  else $error("amu_dbg: frozen spy stopped on an entry that holds no event");

  a_stop_latest :
  assert property (@(posedge clk_i) disable iff (in_reset) frozen && held_q != 0 |->
      stopped_entry_i == model_latest_q || stopped_entry_i == model_latest_q - 1'b1)
  else $error("amu_dbg: frozen spy stopped on an event older than the latest two complete ones");

  a_frozen_no_write :
  assert property (@(posedge clk_i) disable iff (in_reset)
      frozen |-> !ram_write && !open_record_i && !record_o && !closing_i)
  else $error("amu_dbg: frozen spy written");

  a_frozen_entries_kept :
  assert property (@(posedge clk_i) disable iff (in_reset) frozen && !rearm_i |=> $stable(
      valid_q
  ) && $stable(
      write_entry_i
  ))
  else $error("amu_dbg: frozen spy entries changed before a re-arm");

  a_rearm_refuses :
  assert property (@(posedge clk_i) disable iff (in_reset) rearm_i |-> !readable_o)
  else $error("amu_dbg: spy readable in the cycle of its re-arm");

  a_read_complete_frozen :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ram_read |-> frozen && !rearm_i && valid_q[read_entry_i])
  else $error("amu_dbg: spy entry read while the spy is not frozen or the entry not complete");

  a_record_complete_frozen :
  assert property (@(posedge clk_i) disable iff (in_reset)
      rec_read_i |-> frozen && valid_q[rec_entry_i])
  else $error("amu_dbg: spy record read while the spy is not frozen or the entry not complete");

  // WRITE STAGE AND RAM PORT
  // A staged write that meets a read is dropped. It must belong to an entry
  // that holds no event, and that entry stays invalid until a re-arm
  // (a_frozen_entries_kept), so no reader can see that it was never written.
  // The data compare uses === because a row or frame word with unknown bits
  // is staged and written as it came, and that is no fault of the stage.
  logic stage_meets_read;
  int unsigned stage_meet_count;  // cycles of c_stage_meets_read, read by the spy bench
  assign stage_meets_read = stage_write_q && ram_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_meet_count <= 0;
    end else if (stage_meets_read) begin
      stage_meet_count <= stage_meet_count + 1;
    end
  end

  a_write_staged :
  assert property (@(posedge clk_i) disable iff (in_reset) ##1 stage_write_q == $past(ram_write))
  else $error("amu_dbg: spy write decided and staged write differ");

  a_stage_meet_abandoned :
  assert property (@(posedge clk_i) disable iff (in_reset)
      stage_meets_read |-> frozen && !valid_q[stage_entry_i])
  else $error("amu_dbg: staged spy write dropped for a read, but its entry holds an event");

  a_read_takes_port :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ram_read |=> port_en_q && !port_we_q && port_addr_q == $past(
      read_addr_i
  ))
  else $error("amu_dbg: spy read did not reach the RAM port");

  a_stage_reaches_ram :
  assert property (@(posedge clk_i) disable iff (in_reset) stage_write_q && !ram_read |=>
      port_en_q && port_we_q && port_addr_q == $past(
      stage_addr_q
  ) && port_wdata_q === $past(
      stage_wdata_q
  ))
  else $error("amu_dbg: staged spy write did not reach the RAM unchanged");

  a_port_enable :
  assert property (@(posedge clk_i) disable iff (in_reset) ##1 port_en_q == $past(
      stage_write_q || ram_read
  ))
  else $error("amu_dbg: spy RAM enabled without a read or a staged write");

  c_stage_meets_read :
  cover property (@(posedge clk_i) disable iff (in_reset) stage_meets_read);

  a_close_after_open :
  assert property (@(posedge clk_i) disable iff (in_reset) close_i && record_o |-> !open_i)
  else $error("amu_dbg: spy event closed in the cycle it opened");

endmodule
