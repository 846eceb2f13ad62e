// Sliding window of calibrated rows around each centre, zero padded in eta
module amu_lbf (
    clk_i,
    rst_ni,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_bank_i,
    row_data_i,
    win_valid_o,
    win_first_o,
    win_last_o,
    win_eta_o,
    win_bank_o,
    win_full_o,
    win_outer_o
);

  `include "amu_defs.vh"

  localparam integer NEAR_ROWS = WIN_REACH + WIN_HALF + 1;  // rows eta+7 down to eta-4
  localparam integer FAR_ROWS = WIN_OUTER_SIDE;  // rows eta-5 down to eta-7
  localparam integer SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank

  input wire clk_i;
  input wire rst_ni;

  input wire row_valid_i;
  input wire row_first_i;
  input wire row_last_i;
  input wire [ETA_W-1:0] row_eta_i;
  input wire row_bank_i;
  input wire [ROW_CAL_W-1:0] row_data_i;

  output wire win_valid_o;
  output wire win_first_o;
  output wire win_last_o;
  output wire [ETA_W-1:0] win_eta_o;
  output wire win_bank_o;
  output wire [WIN_FULL_W-1:0] win_full_o;
  output wire [WIN_OUTER_W-1:0] win_outer_o;

  genvar row;
  genvar phi;

  // ROW SHIFT REGISTER
  // The window is the shift register itself, and idle cycles shift in zero
  // rows as the eta padding. Seven idle cycles between events would keep
  // every window inside its event, and the row stream leaves at least 14.
  // Position 0 holds row eta+7 of the centre on the outputs.
  reg [NEAR_ROWS*ROW_CAL_W-1:0] near_q;
  reg [FAR_ROWS*ROW_ET_W-1:0] far_q;
  wire [ROW_CAL_W-1:0] row_in = row_valid_i ? row_data_i : {ROW_CAL_W{1'b0}};
  wire [ROW_ET_W-1:0] near_oldest_et;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_oldest_et
      assign near_oldest_et[phi*CAL_ET_W+:CAL_ET_W] =
          near_q[(NEAR_ROWS-1)*ROW_CAL_W+phi*CTW_W+CTW_ET_LSB+:CAL_ET_W];
    end
  endgenerate

  always @(posedge clk_i) begin
    near_q <= {near_q[(NEAR_ROWS-1)*ROW_CAL_W-1:0], row_in};
    far_q  <= {far_q[(FAR_ROWS-1)*ROW_ET_W-1:0], near_oldest_et};
  end

  // WINDOW TAPS
  generate
    for (row = 0; row < WIN_FULL_ROWS; row = row + 1) begin : g_full
      localparam integer POSITION = WIN_REACH + WIN_HALF - row;
      assign win_full_o[row*ROW_CAL_W+:ROW_CAL_W] = near_q[POSITION*ROW_CAL_W+:ROW_CAL_W];
    end

    for (row = 0; row < WIN_OUTER_SIDE; row = row + 1) begin : g_outer
      localparam integer LOWER = WIN_OUTER_SIDE - 1 - row;  // in far_q
      localparam integer UPPER = WIN_OUTER_SIDE - 1 - row;  // in near_q
      assign win_outer_o[row*ROW_ET_W+:ROW_ET_W] = far_q[LOWER*ROW_ET_W+:ROW_ET_W];
      for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_phi
        assign win_outer_o[(WIN_OUTER_SIDE+row)*ROW_ET_W+phi*CAL_ET_W+:CAL_ET_W] =
            near_q[UPPER*ROW_CAL_W+phi*CTW_W+CTW_ET_LSB+:CAL_ET_W];
      end
    end
  endgenerate

  // CENTRE SIDEBAND
  reg [LBF_DLY*SIDE_W-1:0] side_q;
  wire [SIDE_W-1:0] side_in = {
    row_valid_i, row_valid_i & row_first_i, row_valid_i & row_last_i, row_eta_i, row_bank_i
  };
  wire [SIDE_W-1:0] side_out = side_q[(LBF_DLY-1)*SIDE_W+:SIDE_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= {(LBF_DLY * SIDE_W) {1'b0}};
    end else begin
      side_q <= {side_q[(LBF_DLY-1)*SIDE_W-1:0], side_in};
    end
  end

  assign win_valid_o = side_out[SIDE_W-1];
  assign win_first_o = side_out[SIDE_W-2];
  assign win_last_o  = side_out[SIDE_W-3];
  assign win_eta_o   = side_out[1+:ETA_W];
  assign win_bank_o  = side_out[0];

endmodule
