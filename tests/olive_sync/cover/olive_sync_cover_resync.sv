// Cover points of the resynchronization decision: edge classes of the action table, phase errors
// around the SJW limit, eligibility and the transmitter rule. Bound into every olive_sync_resync.
module olive_sync_cover_resync
  import olive_sync_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_rx_fall,
    input logic            [POS_W-1:0] i_position,
    input segment_e                    i_segment,
    input logic                        i_prev_sample,
    input logic                        i_hs_enable,
    input logic                        i_tx_dominant,
    input timing_derived_t             i_derived,
    input logic                        i_synced,
    input logic                        i_config_fault
);

  logic             eligible;
  logic             resync_edge;
  logic             late;
  logic [POS_W-1:0] early_magnitude;
  logic [POS_W-1:0] sjw_below;
  logic [POS_W-1:0] sjw_above;

  // Edge eligibility and the phase error as the specification defines them: late e = c, early
  // -e = N - c with N = bit_last + 1
  assign eligible = i_rx_fall && (i_prev_sample == RECESSIVE) && !i_synced;
  assign resync_edge = eligible && !i_hs_enable;
  assign late = (i_segment != SEG_PHASE2);
  assign early_magnitude = i_derived.bit_last + POS_W'(1) - i_position;
  assign sjw_below = i_derived.sjw_clks - POS_W'(1);
  assign sjw_above = i_derived.sjw_clks + POS_W'(1);

  // Phase error one clock below, at and one clock above SJW x P, late and early
  c_late_below_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && late && !i_tx_dominant && (i_position == sjw_below));

  c_late_at_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && late && !i_tx_dominant && (i_position == i_derived.sjw_clks));

  c_late_above_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && late && !i_tx_dominant && (i_position == sjw_above));

  c_early_below_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && !late && (early_magnitude == sjw_below));

  c_early_at_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && !late && (early_magnitude == i_derived.sjw_clks));

  c_early_above_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && !late && (early_magnitude == sjw_above));

  // An edge inside PHASE_SEG2 (early edge), in the sample clock itself (late), inside SYNC_SEG
  // after its first clock (corrected, unlike ISO 11898-1), and at position 0 (no correction)
  c_edge_in_phase_seg2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && (i_segment == SEG_PHASE2));

  c_edge_in_sample_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && (i_position == i_derived.sp_pos));

  c_edge_in_sync_seg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && (i_position != '0) && (i_position < POS_W'(i_derived.prescaler)));

  c_edge_at_bit_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && (i_position == '0));

  // The transmitter rule: a late edge while this node drives dominant is its own echo
  c_own_echo_ignored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      resync_edge && late && (i_position != '0) && i_tx_dominant);

  // Hard sync before the sample point (bit restarts) and after it (next bit starts)
  c_hard_sync_before_sp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      eligible && i_hs_enable && late);

  c_hard_sync_after_sp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      eligible && i_hs_enable && !late);

  // Edges that are not eligible: a second edge in one sample-point interval, an edge after a
  // dominant sample
  c_second_edge_ignored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_rx_fall && (i_prev_sample == RECESSIVE) && i_synced);

  c_edge_after_dominant_sample :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
      i_rx_fall && (i_prev_sample == DOMINANT));

endmodule

bind olive_sync_resync olive_sync_cover_resync u_cover_resync (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rx_fall(i_rx_fall),
    .i_position(i_position),
    .i_segment(i_segment),
    .i_prev_sample(i_prev_sample),
    .i_hs_enable(i_hs_enable),
    .i_tx_dominant(i_tx_dominant),
    .i_derived(i_derived),
    .i_synced(synced_r),
    .i_config_fault(i_config_fault)
);
