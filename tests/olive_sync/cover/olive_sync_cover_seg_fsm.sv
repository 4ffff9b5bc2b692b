// Cover points of the segment FSM: limited corrections, a shortening that ends the bit, triple
// sampling (discard on synchronization, outvoted sample, missing sample), the shortest quantum.
module olive_sync_cover_seg_fsm
  import olive_sync_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input timing_derived_t i_derived,
    input sync_action_e    i_action,
    input logic            i_rx_level,
    input logic            i_sam,
    input logic            i_config_fault,
    input logic            i_sample_now,
    input logic            i_sample_value,
    input logic            i_shorten_to_zero,
    input logic            i_first_taken,
    input logic            i_second_taken
);

  // SJW-limited corrections: PHASE_SEG1 lengthened, PHASE_SEG2 shortened, and a shortening
  // whose new position is the bit end, which starts the next bit at once
  c_limited_lengthen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_action == ACT_LENGTHEN);

  c_limited_shorten :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_action == ACT_SHORTEN);

  c_shorten_to_bit_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      (i_action == ACT_SHORTEN) && i_shorten_to_zero);

  // Triple sampling: samples taken before a synchronization are discarded; a majority that
  // outvotes the sample-clock level; a sample clock with an earlier sample missing
  c_sam_discard_on_sync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_sam && (i_first_taken || i_second_taken) && (i_action != ACT_NONE));

  c_sam_outvoted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_sam && i_sample_now && (i_sample_value != i_rx_level));

  c_sam_sample_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_sam && i_sample_now && !(i_first_taken && i_second_taken));

  // The shortest quantum, one clock, sampled
  c_prescaler_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      (i_derived.prescaler == FIELD_W'(1)) && i_sample_now);

endmodule

bind olive_sync_seg_fsm olive_sync_cover_seg_fsm u_cover_seg_fsm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_derived(i_derived),
    .i_action(i_action),
    .i_rx_level(i_rx_level),
    .i_sam(i_sam),
    .i_config_fault(i_config_fault),
    .i_sample_now(o_sample_now),
    .i_sample_value(o_sample_value),
    .i_shorten_to_zero(shorten_to_zero),
    .i_first_taken(first_taken_r),
    .i_second_taken(second_taken_r)
);
