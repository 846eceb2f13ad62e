// Assertions on the output framer's frame shape, timing and record queue.
module amu_ofm_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic evt_valid_i,
    input logic jet_list_valid_i,
    input logic sum_valid_i,
    input logic tmg_resync_i,
    input logic [255:0] ofm_data_o,
    input logic [3:0] ofm_valid_o,
    input logic [3:0] ofm_sof_o,
    input logic ofm_retire_valid_o,
    input logic ofm_retire_sent_o,
    input logic [2:0] queue_count_q
);

  `include "amu_defs.vh"

  localparam int QUEUE_DEPTH = 4;

  logic in_reset;
  assign in_reset = !rst_ni;

  // FRAME SHAPE
  a_links_together :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_valid_o == {4{ofm_valid_o[0]}} && ofm_sof_o == {4{ofm_sof_o[0]}})
  else $error("amu_ofm: output links out of step");

  a_sof_starts_frame :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> ofm_valid_o[0] && !$past(ofm_valid_o[0]))
  else $error("amu_ofm: start of frame inside a frame");

  a_frame_length :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> ofm_valid_o[0] [* OFM_FRAME_WORDS] ##1 !ofm_valid_o[0])
  else $error("amu_ofm: frame not %0d words long", OFM_FRAME_WORDS);

  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !ofm_valid_o[0] |-> ofm_data_o == '0 && ofm_sof_o == '0)
  else $error("amu_ofm: data outside a frame");

  // TIMING
  a_frame_after_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> $past(evt_valid_i, OFM_FRAME_START))
  else $error("amu_ofm: frame not %0d cycles after its record", OFM_FRAME_START);

  // The frame waits OFM_SUM_WAIT cycles (at least one) for the sum words,
  // so the list strobe comes that much before payload word 0.
  a_list_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |=> $past(jet_list_valid_i, OFM_SUM_WAIT))
  else $error("amu_ofm: jet list not %0d cycles before payload word 0", OFM_SUM_WAIT);

  // The sums are loaded in the cycle the last payload word is formed
  a_sums_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> ##OFM_PAYLOAD_WORDS sum_valid_i)
  else $error("amu_ofm: sum words not loaded when the last payload word is formed");

  a_retire_with_crc :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o && ofm_retire_sent_o |-> ofm_valid_o[0]
      && $past(ofm_sof_o[0], OFM_FRAME_WORDS - 1))
  else $error("amu_ofm: retire of a sent frame away from its CRC word");

  a_retire_after_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o |-> $past(evt_valid_i, OFM_FRAME_START + OFM_FRAME_WORDS - 1))
  else $error("amu_ofm: retire not at the frame's end");

  // RECORD QUEUE
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (in_reset)
      evt_valid_i |-> queue_count_q < QUEUE_DEPTH)
  else $error("amu_ofm: record queue overflow");

  c_resync_in_frame :
  cover property (@(posedge clk_i) disable iff (in_reset) tmg_resync_i && ofm_valid_o[0]);

endmodule
