// Behavioural core of the fakeregfile two-port register file macros.
module amu_model_fakeregfile #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg     [WIDTH-1:0] mem   [0:DEPTH-1];
  integer             index;

  // WRITE PORT
  // A set wmask_in bit writes that bit.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        mem[index] <= {WIDTH{1'bx}};
      end
    end
  end

  // READ PORT
  // The Liberty model says nothing of a read and a write of one address at
  // the same edge, so that read returns X, as does a cycle without ren_in.
  // Both ports are taken to share one clock.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && waddr_in === raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
