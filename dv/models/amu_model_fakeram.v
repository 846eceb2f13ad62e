// Behavioural core of the fakeram7 single-port SRAM macros.
module amu_model_fakeram #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem   [0:DEPTH-1];
  integer             index;

  // The Liberty model defines rd_out only after a read, so it goes to X after
  // a write and in every cycle without ce_in. An unknown control corrupts the
  // whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && (^we_in === 1'bx || ^addr_in === 1'bx)) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        mem[index] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
    end else begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        mem[index] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
