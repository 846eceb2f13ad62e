// Event count of the chip from a majority vote of the links, and the link record.
module amu_lnk_count (
    clk_i,
    rst_ni,
    vote_start_i,
    voter_i,
    vote_word_i,
    word1_i,
    loss_i,
    masked_i,
    exp_bcid_i,
    tmg_run_i,
    tmg_resync_i,
    number_only_i,
    evt_valid_o,
    evt_num_o,
    evt_bcid_o,
    evt_masked_o,
    evt_predicted_o,
    evt_restart_o,
    mismatch_o,
    loaded_o,
    last_event_o,
    last_masked_o
);

  `include "amu_defs.vh"

  localparam integer GROUPS = 4;  // popcount groups in the first vote stage
  localparam integer GROUP_LINKS = NUM_LINKS / GROUPS;
  localparam integer PART_W = $clog2(GROUP_LINKS + 1);
  localparam integer TOTAL_W = $clog2(NUM_LINKS + 1);

  input wire clk_i;
  input wire rst_ni;
  input wire vote_start_i;  // every voter's word 1 is on vote_word_i
  input wire [NUM_LINKS-1:0] voter_i;
  input wire [NUM_LINKS*LINK_W-1:0] vote_word_i;
  input wire [NUM_LINKS*LINK_W-1:0] word1_i;
  input wire [NUM_LINKS-1:0] loss_i;
  input wire [NUM_LINKS-1:0] masked_i;
  input wire [BCID_W-1:0] exp_bcid_i;
  input wire tmg_run_i;
  input wire tmg_resync_i;
  input wire number_only_i;  // the window takes a number and starts no event
  output wire evt_valid_o;
  output reg [EVT_NUM_W-1:0] evt_num_o;
  output reg [BCID_W-1:0] evt_bcid_o;
  output reg [NUM_LINKS-1:0] evt_masked_o;
  output reg evt_predicted_o;
  output wire evt_restart_o;
  output reg [NUM_LINKS-1:0] mismatch_o;
  output wire loaded_o;
  output reg [EVT_NUM_W-1:0] last_event_o;
  output reg [NUM_LINKS-1:0] last_masked_o;

  integer link;
  integer group;
  integer bit_index;
  integer sum_group;
  integer sum_bit;
  integer compare_link;

  // VOTE, PARTIAL COUNTS
  reg [EVT_NUM_W*GROUPS*PART_W-1:0] ones_part;
  reg [GROUPS*PART_W-1:0] voters_part;
  reg [EVT_NUM_W*GROUPS*PART_W-1:0] ones_part_q;
  reg [GROUPS*PART_W-1:0] voters_part_q;
  reg vote_b_q;

  always @(*) begin
    ones_part   = {(EVT_NUM_W * GROUPS * PART_W) {1'b0}};
    voters_part = {(GROUPS * PART_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (link = group * GROUP_LINKS; link < (group + 1) * GROUP_LINKS; link = link + 1) begin
        voters_part[group*PART_W+:PART_W] = voters_part[group*PART_W+:PART_W]
            + {{(PART_W - 1) {1'b0}}, voter_i[link]};
        for (bit_index = 0; bit_index < EVT_NUM_W; bit_index = bit_index + 1) begin
          ones_part[(bit_index*GROUPS+group)*PART_W+:PART_W] =
              ones_part[(bit_index*GROUPS+group)*PART_W+:PART_W]
              + {{(PART_W - 1) {1'b0}}, voter_i[link] & vote_word_i[link*LINK_W+bit_index]};
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (vote_start_i) begin
      ones_part_q   <= ones_part;
      voters_part_q <= voters_part;
    end
  end

  // VOTE, MAJORITY
  // A bit is 1 when more than half of the voters send 1, so a tie gives 0.
  reg [TOTAL_W-1:0] ones_total;
  reg [TOTAL_W-1:0] voters_total;
  reg [EVT_NUM_W-1:0] majority;
  reg [EVT_NUM_W-1:0] vote_q;
  reg any_voter_q;
  reg vote_c_q;

  always @(*) begin
    voters_total = {TOTAL_W{1'b0}};
    for (sum_group = 0; sum_group < GROUPS; sum_group = sum_group + 1) begin
      voters_total = voters_total
          + {{(TOTAL_W - PART_W) {1'b0}}, voters_part_q[sum_group*PART_W+:PART_W]};
    end
    for (sum_bit = 0; sum_bit < EVT_NUM_W; sum_bit = sum_bit + 1) begin
      ones_total = {TOTAL_W{1'b0}};
      for (sum_group = 0; sum_group < GROUPS; sum_group = sum_group + 1) begin
        ones_total = ones_total
            + {{(TOTAL_W - PART_W) {1'b0}}, ones_part_q[(sum_bit*GROUPS+sum_group)*PART_W+:PART_W]};
      end
      majority[sum_bit] = {ones_total, 1'b0} > {1'b0, voters_total};
    end
  end

  // The vote plus one gets a cycle of its own, because vote_q also feeds
  // the two word compares of every link.
  reg [EVT_NUM_W-1:0] vote_next_q;

  always @(posedge clk_i) begin
    if (vote_b_q) begin
      vote_q <= majority;
    end
    vote_next_q <= vote_q + 1'b1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_voter_q <= 1'b0;
    end else if (vote_b_q) begin
      any_voter_q <= voters_total != {TOTAL_W{1'b0}};
    end
  end

  // COUNT STATE
  reg loaded_q;
  reg [EVT_NUM_W-1:0] next_num_q;  // number of the next event unless reloaded
  reg prev_differs_q;  // the previous event's vote differed from its number
  reg [EVT_NUM_W-1:0] prev_vote_next_q;  // previous vote plus one
  reg restart_q;

  // NUMBER DECISION
  // Each link's word 1 is compared with both candidate numbers in parallel,
  // and the reload decision only picks one of the two results.
  wire vote_differs = vote_q != next_num_q;
  wire vote_steps = vote_q == prev_vote_next_q;
  wire reload = loaded_q & any_voter_q & prev_differs_q & vote_differs & vote_steps;
  wire use_vote = any_voter_q & (~loaded_q | reload);
  wire checked = loaded_q | any_voter_q;
  reg [NUM_LINKS-1:0] differs_vote;
  reg [NUM_LINKS-1:0] differs_next;

  always @(*) begin
    for (compare_link = 0; compare_link < NUM_LINKS; compare_link = compare_link + 1) begin
      differs_vote[compare_link] = word1_i[compare_link*LINK_W+:LINK_W] != vote_q;
      differs_next[compare_link] = word1_i[compare_link*LINK_W+:LINK_W] != next_num_q;
    end
  end

  wire [NUM_LINKS-1:0] mismatch = voter_i & (use_vote ? differs_vote
      : (differs_next & {NUM_LINKS{loaded_q}}));

  // LINK RECORD
  // A window that starts no event leaves the record fields alone, because the
  // rows of an earlier event may still be using its mask. Whether it starts
  // one is taken from the run state of the cycle before the record.
  reg rec_pending_q;
  reg rec_loaded_q;
  reg rec_differs_q;
  reg [EVT_NUM_W-1:0] rec_num_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_b_q        <= 1'b0;
      vote_c_q        <= 1'b0;
      rec_pending_q   <= 1'b0;
      evt_num_o       <= {EVT_NUM_W{1'b0}};
      evt_bcid_o      <= {BCID_W{1'b0}};
      evt_masked_o    <= {NUM_LINKS{1'b1}};
      evt_predicted_o <= 1'b1;
      mismatch_o      <= {NUM_LINKS{1'b0}};
      rec_loaded_q    <= 1'b0;
      rec_differs_q   <= 1'b0;
      rec_num_q       <= {EVT_NUM_W{1'b0}};
    end else begin
      vote_b_q      <= vote_start_i;
      vote_c_q      <= vote_b_q;
      rec_pending_q <= vote_c_q;
      if (vote_c_q) begin
        rec_num_q     <= use_vote ? vote_q : next_num_q;
        rec_loaded_q  <= checked;
        rec_differs_q <= loaded_q & any_voter_q & ~reload & vote_differs;
      end
      if (vote_c_q & tmg_run_i & ~number_only_i) begin
        evt_num_o       <= use_vote ? vote_q : next_num_q;
        evt_bcid_o      <= exp_bcid_i;
        evt_masked_o    <= masked_i | loss_i | mismatch;
        evt_predicted_o <= ~checked;
        mismatch_o      <= mismatch;
      end
    end
  end

  // The record is offered every slot and leaves only while events are started
  wire number_used = rec_pending_q & tmg_run_i;
  assign evt_valid_o   = number_used & ~number_only_i;
  assign evt_restart_o = restart_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q         <= 1'b0;
      next_num_q       <= {EVT_NUM_W{1'b0}};
      prev_differs_q   <= 1'b0;
      prev_vote_next_q <= {EVT_NUM_W{1'b0}};
      restart_q        <= 1'b1;
      last_event_o     <= {EVT_NUM_W{1'b0}};
      last_masked_o    <= {NUM_LINKS{1'b1}};
    end else if (tmg_resync_i) begin
      loaded_q       <= 1'b0;
      next_num_q     <= {EVT_NUM_W{1'b0}};
      prev_differs_q <= 1'b0;
      restart_q      <= 1'b1;
    end else if (number_used) begin
      loaded_q         <= rec_loaded_q;
      next_num_q       <= rec_num_q + 1'b1;
      prev_differs_q   <= rec_differs_q;
      prev_vote_next_q <= vote_next_q;
      if (~number_only_i) begin
        restart_q     <= 1'b0;
        last_event_o  <= evt_num_o;
        last_masked_o <= evt_masked_o;
      end
    end
  end

  assign loaded_o = loaded_q;

endmodule
