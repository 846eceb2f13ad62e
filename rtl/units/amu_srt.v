// Streaming top-N of one event's candidates, ranked per row and merged

module amu_srt #(
    parameter integer SLOTS  = 18,
    parameter integer LIST_N = 12
) (
    input  wire                 clk_i,
    input  wire                 rst_ni,
    input  wire                 row_valid_i,
    input  wire                 row_first_i,
    input  wire                 row_last_i,
    input  wire [ SLOTS*32-1:0] row_cand_i,
    output reg                  list_valid_o,
    output reg  [LIST_N*32-1:0] list_o
);

  `include "amu_defs.vh"

  localparam integer ROW_W = SLOTS * CAND_W;
  localparam integer LIST_W = LIST_N * CAND_W;
  localparam integer WINS = LIST_N * LIST_N;
  localparam integer ROW_STAGES = 3;  // pair compare, rank count, place
  localparam integer PIPE_DLY = ROW_STAGES + 5;  // plus input, merge and final merge
  localparam integer PAD_DLY = (SRT_DLY > PIPE_DLY) ? SRT_DLY - PIPE_DLY : 0;

  // INPUT REGISTER
  reg             in_valid_q;
  reg             in_first_q;
  reg             in_last_q;
  reg [ROW_W-1:0] in_cand_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= row_valid_i;
      in_first_q <= row_valid_i & row_first_i;
      in_last_q  <= row_valid_i & row_last_i;
    end
  end

  always @(posedge clk_i) begin
    in_cand_q <= row_cand_i;
  end

  // ROW RANKING
  wire [    LIST_W-1:0] row_list;
  reg  [ROW_STAGES-1:0] row_valid_q;
  reg  [ROW_STAGES-1:0] row_first_q;
  reg  [ROW_STAGES-1:0] row_last_q;

  amu_srt_row #(
      .SLOTS (SLOTS),
      .LIST_N(LIST_N)
  ) u_row (
      .clk_i     (clk_i),
      .row_cand_i(in_cand_q),
      .row_list_o(row_list)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= {ROW_STAGES{1'b0}};
      row_first_q <= {ROW_STAGES{1'b0}};
      row_last_q  <= {ROW_STAGES{1'b0}};
    end else begin
      row_valid_q <= {row_valid_q[ROW_STAGES-2:0], in_valid_q};
      row_first_q <= {row_first_q[ROW_STAGES-2:0], in_first_q};
      row_last_q  <= {row_last_q[ROW_STAGES-2:0], in_last_q};
    end
  end

  // MERGE SCHEDULE
  // Even and odd rows of an event merge into two running lists, so each
  // list has two cycles for its compare and pick. The list due for a
  // compare sits in list_cmp_q and the list being picked in list_pick_q.
  // The two swap on every cycle of an event, which keeps multiplexers off
  // the compare and pick paths. After the last row has been merged, the
  // same compare and pick merge the two lists into the event's list.
  wire row_start = row_valid_q[ROW_STAGES-2] & row_first_q[ROW_STAGES-2];
  reg pick_valid_q;
  reg pick_last_q;
  reg pick_final_q;
  reg [PAD_DLY:0] final_q;  // last row merged, then any padding
  wire [PAD_DLY+1:0] final_wait = {final_q, pick_valid_q & pick_last_q};
  wire final_load = final_wait[PAD_DLY];
  wire final_cmp = final_wait[PAD_DLY+1];
  wire lists_turn = row_valid_q[ROW_STAGES-1] | pick_valid_q | final_cmp;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_last_q  <= 1'b0;
      pick_final_q <= 1'b0;
    end else begin
      pick_valid_q <= row_valid_q[ROW_STAGES-1];
      pick_last_q  <= row_last_q[ROW_STAGES-1];
      pick_final_q <= final_cmp;
    end
  end

  // MERGE COMPARE
  // The compared row list is registered here. For the final merge it takes
  // the running list that the last row did not merge into. Without padding
  // that list is loaded on the edge that swaps the two, so it is read from
  // list_cmp_q, and with padding from list_pick_q.
  reg  [LIST_W-1:0] list_cmp_q;
  reg  [LIST_W-1:0] list_pick_q;
  reg  [LIST_W-1:0] cmp_row_q;
  wire [LIST_W-1:0] final_other = (PAD_DLY == 0) ? list_cmp_q : list_pick_q;
  wire [  WINS-1:0] cmp_wins;
  reg  [  WINS-1:0] pick_wins_q;
  reg  [LIST_W-1:0] pick_row_q;

  always @(posedge clk_i) begin
    cmp_row_q <= final_load ? final_other : row_list;
  end

  amu_srt_cmp #(
      .LIST_N(LIST_N)
  ) u_cmp (
      .list_x_i(cmp_row_q),
      .list_y_i(list_cmp_q),
      .wins_o  (cmp_wins)
  );

  always @(posedge clk_i) begin
    pick_wins_q <= cmp_wins;
    pick_row_q  <= cmp_row_q;
  end

  // MERGE PICK
  wire [LIST_W-1:0] merged;

  amu_srt_pick #(
      .LIST_N(LIST_N)
  ) u_pick (
      .list_x_i(pick_row_q),
      .list_y_i(list_pick_q),
      .wins_i  (pick_wins_q),
      .list_o  (merged)
  );

  // RUNNING LISTS
  // Both lists are emptied as the first row reaches the merge, which is
  // after the previous event's final merge has read them.
  always @(posedge clk_i) begin
    if (row_start) begin
      list_cmp_q  <= {LIST_W{1'b0}};
      list_pick_q <= {LIST_W{1'b0}};
    end else if (lists_turn) begin
      list_cmp_q  <= pick_valid_q ? merged : list_pick_q;
      list_pick_q <= list_cmp_q;
    end
  end

  // FINAL MERGE
  // Padding up to SRT_DLY delays only the start of the final merge. The
  // running lists hold still meanwhile, because the next event's first row
  // clears them no earlier than three idle cycles plus the padding later.
  integer stage;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q      <= {(PAD_DLY + 1) {1'b0}};
      list_valid_o <= 1'b0;
    end else begin
      final_q[0] <= pick_valid_q & pick_last_q;
      for (stage = 1; stage <= PAD_DLY; stage = stage + 1) begin
        final_q[stage] <= final_q[stage-1];
      end
      list_valid_o <= pick_final_q;
    end
  end

  always @(posedge clk_i) begin
    if (pick_final_q) begin
      list_o <= merged;
    end
  end

endmodule
