module amu_ram_sp_checks #(
    parameter int DEPTH = 64
) (
    input logic                     clk_i,
    input logic                     en_i,
    input logic                     we_i,
    input logic [$clog2(DEPTH)-1:0] addr_i
);

  logic started = 1'b0;

  // The owner's synchronous reset reaches the controls at the first edge.
  always @(posedge clk_i) started <= 1'b1;

  a_control_known :
  assert property (@(posedge clk_i) started |-> !$isunknown(en_i));

  a_access_known :
  assert property (@(posedge clk_i) started && en_i |-> !$isunknown({we_i, addr_i}));

  a_address_in_range :
  assert property (@(posedge clk_i) started && en_i |-> 32'(addr_i) < DEPTH);

endmodule

module amu_ram_1r1w_checks #(
    parameter int DEPTH = 64
) (
    input logic                     clk_i,
    input logic                     we_i,
    input logic [$clog2(DEPTH)-1:0] waddr_i,
    input logic                     re_i,
    input logic [$clog2(DEPTH)-1:0] raddr_i
);

  logic started = 1'b0;

  // The owner's synchronous reset reaches the controls at the first edge.
  always @(posedge clk_i) started <= 1'b1;

  a_control_known :
  assert property (@(posedge clk_i) started |-> !$isunknown({we_i, re_i}));

  a_write_known :
  assert property (@(posedge clk_i) started && we_i |-> !$isunknown(
      waddr_i
  ) && 32'(waddr_i) < DEPTH);

  a_read_known :
  assert property (@(posedge clk_i) started && re_i |-> !$isunknown(
      raddr_i
  ) && 32'(raddr_i) < DEPTH);

endmodule

bind amu_ram_sp amu_ram_sp_checks #(
    .DEPTH(DEPTH)
) u_checks (
    .clk_i (clk_i),
    .en_i  (en_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);

bind amu_ram_1r1w amu_ram_1r1w_checks #(
    .DEPTH(DEPTH)
) u_checks (
    .clk_i  (clk_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .re_i   (re_i),
    .raddr_i(raddr_i)
);
