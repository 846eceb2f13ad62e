module srt_finish #(
    parameter longint WATCHDOG_CYCLES = 2_000_000
) (
    input logic clk_i,
    input logic finished_i,
    input int   errors_i
);

  longint cycles = 0;
  longint limit = WATCHDOG_CYCLES;

  initial void'($value$plusargs("watchdog=%d", limit));

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (finished_i) begin
      if (errors_i != 0) $fatal(1, "%0d errors", errors_i);
      $display("TEST PASSED");
      $finish;
    end
    if (cycles > limit) $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

endmodule

// Jet list: 18 slots, TOP_N entries
module tb_srt;
  `include "amu_defs.vh"
srt_env #(
      .SLOTS (JET_SLOTS),
      .LIST_N(TOP_N)
  ) u_env ();
  srt_finish u_finish (
      .clk_i     (u_env.clk),
      .finished_i(u_env.finished),
      .errors_i  (u_env.errors)
  );
endmodule

// e/gamma list: 36 slots, TOP_N entries
module tb_srt_wide;
  `include "amu_defs.vh"
srt_env #(
      .SLOTS (EG_SLOTS),
      .LIST_N(TOP_N)
  ) u_env ();
  srt_finish u_finish (
      .clk_i     (u_env.clk),
      .finished_i(u_env.finished),
      .errors_i  (u_env.errors)
  );
endmodule

// Large-radius list: LRJ_SRT_SLOTS slots, TOP_N entries
module tb_srt_lrj;
  `include "amu_defs.vh"
  srt_env #(
      .SLOTS (LRJ_SRT_SLOTS),
      .LIST_N(TOP_N)
  ) u_env ();
  srt_finish u_finish (
      .clk_i     (u_env.clk),
      .finished_i(u_env.finished),
      .errors_i  (u_env.errors)
  );
endmodule

// Six entries from 18 slots in either build
module tb_srt_short;
  srt_env #(
      .SLOTS (18),
      .LIST_N(6)
  ) u_env ();
  srt_finish u_finish (
      .clk_i     (u_env.clk),
      .finished_i(u_env.finished),
      .errors_i  (u_env.errors)
  );
endmodule

// One slot per tower of a row, the widest use of the sorter
module tb_srt_row;
  `include "amu_defs.vh"
  srt_env #(
      .SLOTS (NUM_PHI),
      .LIST_N(TOP_N)
  ) u_env ();
  srt_finish u_finish (
      .clk_i     (u_env.clk),
      .finished_i(u_env.finished),
      .errors_i  (u_env.errors)
  );
endmodule
