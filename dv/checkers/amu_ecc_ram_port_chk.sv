module amu_ecc_ram_port_chk #(
    parameter int RAMS   = 2,
    parameter int DEPTH  = 64,
    parameter int DATA_W = 64,
    parameter int WORD_W = 72,
    parameter int RAM_W  = 1,
    parameter int ADDR_W = 6
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [         RAMS-1:0] en_i,
    input logic [         RAMS-1:0] we_i,
    input logic [  RAMS*ADDR_W-1:0] addr_i,
    input logic [  RAMS*DATA_W-1:0] wdata_i,
    input logic [  RAMS*WORD_W-1:0] rdata_o,
    input logic                     scrub_start_i,
    input logic                     scrub_en_i,
    input logic [             15:0] scrub_period_i,
    input logic                     scrub_corrected_o,
    input logic                     scrub_uncorrectable_o,
    input logic [        RAM_W-1:0] scrub_ram_o,
    input logic [       ADDR_W-1:0] scrub_addr_o,
    input logic                     writeback_o
);

  import ecc_ref_pkg::*;

  // A change of the period this many cycles before a scrub report may still
  // govern the read behind it, so the spacing check skips that pair.
  localparam int REPORT_LAG_MAX = 8;

  logic [DATA_W-1:0] ref_data      [RAMS][DEPTH];  // last user write, kept over a core reset
  logic              ref_valid     [RAMS][DEPTH] = '{default: '0};
  longint            last_write    [RAMS][DEPTH] = '{default: -1000};
  logic [  RAMS-1:0] expect_valid;
  logic [DATA_W-1:0] expect_data   [RAMS];
  logic [  RAMS-1:0] read_seen;
  logic [  RAMS-1:0] hold_due;
  logic [RAMS*WORD_W-1:0] rdata_prev;
  logic              started;
  logic              pending;
  logic              pending_written;
  logic              pending_maybe_cancelled;
  logic [ RAM_W-1:0] pending_ram;
  logic [ADDR_W-1:0] pending_addr;
  longint            cycle = 0;
  longint            last_report;
  longint            last_change;
  logic              report_seen;
  logic [      15:0] period_prev;
  logic [      15:0] period_min;

  wire               report = scrub_corrected_o || scrub_uncorrectable_o;

  // The write-back can come in the cycle of its report. A user write to the
  // word in the cycles before the report may have come after the scrub read
  // and cancelled the write-back, or before it, so it is not held against
  // either outcome.
  wire               target_known = pending || scrub_corrected_o;
  wire [RAM_W-1:0]   target_ram = scrub_corrected_o ? scrub_ram_o : pending_ram;
  wire               written_before = report && 32'(scrub_ram_o) < RAMS && 32'(scrub_addr_o) < DEPTH
      && cycle - last_write[scrub_ram_o][scrub_addr_o] <= REPORT_LAG_MAX;
  wire               target_written = !scrub_corrected_o && pending_written;

  always_comb period_min = (scrub_period_i == 0) ? 16'd1 : scrub_period_i;

  // REFERENCE OF THE USER WRITES
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    for (int ram = 0; ram < RAMS; ram++) begin
      if (rst_ni && en_i[ram] && we_i[ram]) begin
        ref_data[ram][addr_i[ram*ADDR_W+:ADDR_W]]  <= wdata_i[ram*DATA_W+:DATA_W];
        ref_valid[ram][addr_i[ram*ADDR_W+:ADDR_W]] <= 1'b1;
        last_write[ram][addr_i[ram*ADDR_W+:ADDR_W]] <= cycle;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_valid <= '0;
      read_seen <= '0;
      hold_due <= '0;
      started <= 1'b0;
      pending <= 1'b0;
      pending_written <= 1'b0;
      report_seen <= 1'b0;
    end else begin
      for (int ram = 0; ram < RAMS; ram++) begin
        hold_due[ram] <= read_seen[ram] && !(en_i[ram] && !we_i[ram]);
        if (en_i[ram] && !we_i[ram]) begin
          expect_valid[ram] <= ref_valid[ram][addr_i[ram*ADDR_W+:ADDR_W]];
          expect_data[ram] <= ref_data[ram][addr_i[ram*ADDR_W+:ADDR_W]];
          read_seen[ram] <= 1'b1;
        end
      end
      if (scrub_start_i) started <= 1'b1;

      // pending write-back and the user writes to its word
      if (scrub_corrected_o && writeback_o) begin
        pending <= 1'b0;
      end else if (scrub_corrected_o) begin
        pending <= 1'b1;
        pending_written <= en_i[scrub_ram_o] && we_i[scrub_ram_o]
            && addr_i[scrub_ram_o*ADDR_W+:ADDR_W] == scrub_addr_o;
        pending_maybe_cancelled <= written_before;
        pending_ram <= scrub_ram_o;
        pending_addr <= scrub_addr_o;
      end else if (writeback_o) begin
        pending <= 1'b0;
      end else if (pending && en_i[pending_ram] && we_i[pending_ram]
                   && addr_i[pending_ram*ADDR_W+:ADDR_W] == pending_addr) begin
        pending_written <= 1'b1;
      end
      if (report) begin
        report_seen <= 1'b1;
        last_report <= cycle;
      end
    end
    period_prev <= scrub_period_i;
    rdata_prev <= rdata_o;
    if (scrub_period_i != period_prev) last_change <= cycle;
  end

  initial last_change = 0;

  // An uncorrectable word is let through, because the bench places double
  // errors on purpose. The proof rules it out.
  function automatic bit decodes_to(logic [WORD_W-1:0] stored, logic [DATA_W-1:0] data);
    decoded_t decoded = decode(word_t'(stored), DATA_W);
    return decoded.uncorrectable || decoded.data[DATA_W-1:0] == data;
  endfunction

  // USER PORTS
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    a_read_last_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) expect_valid[ram] |-> decodes_to(
        rdata_o[ram*WORD_W+:WORD_W], expect_data[ram]
    ))
    else
      $error("RAM %0d: rdata %h is not the last data written, %h", ram,
             rdata_o[ram*WORD_W+:WORD_W], expect_data[ram]);

    a_read_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hold_due[ram] |-> rdata_o[ram*WORD_W+:WORD_W] == rdata_prev[ram*WORD_W+:WORD_W])
    else
      $error("RAM %0d: rdata changed without a user read, %h to %h", ram,
             rdata_prev[ram*WORD_W+:WORD_W], rdata_o[ram*WORD_W+:WORD_W]);
  end

  // SCRUBBER
  a_report_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {scrub_corrected_o, scrub_uncorrectable_o, writeback_o}
  ));

  a_report_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report |-> !$isunknown(
      {scrub_ram_o, scrub_addr_o}
  ) && 32'(scrub_ram_o) < RAMS && 32'(scrub_addr_o) < DEPTH);

  a_report_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scrub_corrected_o && scrub_uncorrectable_o));

  a_scrub_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started |-> !report && !writeback_o);

  a_report_after_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report |-> !pending || pending_written || pending_maybe_cancelled)
  else $error("scrub report before the pending write-back of RAM %0d word %0d", pending_ram,
              pending_addr);

  a_writeback_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_o |-> target_known
      && !scrub_uncorrectable_o);

  a_writeback_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_o |-> !en_i[target_ram])
  else $error("write-back to RAM %0d in a cycle of a user access", target_ram);

  a_writeback_cancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_o |-> !target_written)
  else $error("write-back to RAM %0d word %0d after a user write", pending_ram, pending_addr);

  a_report_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report && report_seen && last_change + REPORT_LAG_MAX < last_report
      |-> cycle - last_report >= longint'(period_min))
  else $error("scrub reports %0d cycles apart, period %0d", cycle - last_report, period_min);

endmodule
