# 400.8 MHz, times in picoseconds
set period 2495
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# port budgets: 30% of the period outside the block, separate early limits
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$period * 0.3}] $data_inputs
set_output_delay -clock clk -max [expr {$period * 0.3}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
set_load 2 [all_outputs]

# Earliest clock arrival at a register or macro clock pin of each unit, at BC,
# rise edge, from the route report of the unit's latest layout, which the
# Implementation document names (Constraints section). The tower mapper's
# figure comes from its reduced build, whose tree is the smaller.
set insertion {
  bcp_control       184.0
  bcp_link_rx        42.8
  bcp_link_align    118.9
  bcp_tower_map     128.5
  bcp_pileup        230.9
  bcp_sum_engine    167.2
  bcp_strip_map     169.6
  bcp_shape         144.0
  bcp_decision      117.2
  bcp_object_sel     84.7
  bcp_side_align     98.5
  bcp_jet           103.6
  bcp_energy         78.1
  bcp_out_format     47.6
  bcp_readout_pipe  299.9
  bcp_derand        225.7
  bcp_side_merge     77.0
}

# Every unit input is driven by a register of another unit on the same chip
# clock tree, so it cannot change before that unit's earliest clock arrival
# plus a clock-to-output delay. The minimum input delay of a port is therefore
# the smallest insertion delay of the unit that drives it, less 30 ps for the
# skew between the units' clock pins on the chip tree, plus 32 ps from CLK to
# QN of DFFHQNx1 at BC. A port with several drivers takes the smallest. Chip
# pins have no layout to measure and keep 145 ps, the value every port had
# before. One value serves both corners, so hold at WC is checked against the
# BC arrival.
set skew_margin 30
set clock_to_output 32
set chip_pins 145

# driving units of each unit's inputs in bcp_top
set drivers {
  bcp_control {
    pins             {rst_n s_axil_awaddr s_axil_awvalid s_axil_wdata s_axil_wstrb s_axil_wvalid s_axil_bready
                      s_axil_araddr s_axil_arvalid s_axil_rready s_timing_valid s_timing_bcr s_timing_ecr
                      s_timing_accept}
    bcp_link_align   {s_release s_release_seq s_aligned_valid s_aligned_index s_aligned_data s_aligned_bunch
                      s_aligned_status s_aligned_strip_data s_align_error s_strip_enable s_align_latency}
    bcp_tower_map    {s_row_valid s_row_zeroed s_row_map_version}
    bcp_strip_map    {s_strip_row_valid s_strip_row_zeroed s_strip_row_map_version}
    bcp_out_format   {s_commit_done}
    bcp_link_rx      {s_rx_locked s_rx_error}
    bcp_derand       {s_readout_error s_readout_busy s_readout_margin_short}
    bcp_readout_pipe {s_readout_side_too_many}
    bcp_side_align   {s_side_release s_side_delay s_side_keep s_side_delay_change s_side_aligned_valid
                      s_side_aligned_index s_side_aligned_data s_side_aligned_status s_side_aligned_bunch
                      s_side_aligned_seq s_side_error}
    bcp_side_merge   {s_side_commit_done}
    {bcp_link_rx bcp_link_align bcp_tower_map bcp_decision bcp_readout_pipe bcp_derand bcp_jet bcp_energy
     bcp_strip_map bcp_pileup bcp_side_align} {s_reg_rdata s_reg_ack s_reg_err}
  }
  bcp_link_rx {
    pins             {rst_n}
    {pins bcp_control} {s_link_data s_link_valid s_link_sof}
    bcp_control      {resync s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_link_align {
    pins             {rst_n}
    bcp_link_rx      {s_rx_valid s_rx_data s_rx_first s_rx_last s_rx_tag s_rx_crc_ok s_rx_bcn_ok s_rx_abort
                      s_rx_locked s_rx_lock_lost}
    bcp_control      {s_xing_valid s_xing_bunch s_xing_seq s_xing_commit timing_resync
                      s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_side_align {
    pins             {rst_n}
    bcp_link_rx      {s_rx_valid s_rx_data s_rx_first s_rx_last s_rx_tag s_rx_crc_ok s_rx_bcn_ok s_rx_abort
                      s_rx_locked s_rx_lock_lost}
    bcp_object_sel   {s_list_valid s_list_objects s_list_keys s_list_mults s_list_overflow s_list_bunch
                      s_list_seq s_list_token s_list_zeroed}
    bcp_link_align   {s_aligned_valid s_aligned_index s_aligned_bunch s_aligned_token s_flush s_align_latency}
    bcp_control      {s_bcr_recover commit_pending s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_tower_map {
    pins             {rst_n}
    bcp_link_align   {s_valid s_index s_data s_bunch s_seq s_token s_status}
    bcp_control      {s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_sum_engine {
    pins             {rst_n}
    bcp_pileup       {s_image_valid s_image_towers s_image_raw s_image_link_err s_image_bunch s_image_seq
                      s_image_token s_image_zeroed}
  }
  bcp_pileup {
    pins             {rst_n}
    bcp_tower_map    {s_image_valid s_image_towers s_image_live s_image_link_err s_image_bunch s_image_seq
                      s_image_token s_image_zeroed}
    bcp_strip_map    {s_strip_strips s_strip_link_error s_strip_zeroed}
    bcp_decision     {s_col_bin_shadow}
    bcp_control      {s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_strip_map {
    pins             {rst_n}
    bcp_link_align   {s_valid s_index s_data s_token s_enable s_status}
    bcp_tower_map    {s_em_mask}
    bcp_control      {s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_shape {
    pins             {rst_n}
    bcp_pileup       {s_image_valid s_strips s_strip_link_error s_zeroed s_towers}
  }
  bcp_decision {
    pins             {rst_n}
    bcp_sum_engine   {s_valid s_col s_em_pairs s_had_core s_em_ring s_had_ring s_roi_prev s_roi_cur s_roi_next
                      s_roi_core s_sat s_link_err s_bunch s_seq s_token s_zeroed}
    bcp_shape        {s_concentration s_width s_had_fraction s_strip_sat s_strip_link_err s_strip_zeroed}
    bcp_control      {commit_pending s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_object_sel {
    pins             {rst_n}
    bcp_decision     {s_valid s_col s_hits s_tau s_em_et s_tau_et s_roi s_local_max s_sat s_link_err s_bunch
                      s_seq s_token s_zeroed}
  }
  bcp_jet {
    pins             {rst_n}
    bcp_sum_engine   {s_sums_valid s_sums_col s_em_ring s_had_ring s_roi_core s_sat s_link_err s_sums_token}
    bcp_decision     {s_dec_valid s_dec_col s_local_max s_col_bin_shadow}
    bcp_control      {commit_pending s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_energy {
    pins             {rst_n}
    bcp_pileup       {s_image_valid s_image_towers s_image_token}
    bcp_decision     {s_col_bin_shadow}
    bcp_control      {s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_out_format {
    pins             {rst_n}
    bcp_object_sel   {s_valid s_objects s_mults s_overflow s_bunch s_seq s_token s_zeroed}
    bcp_jet          {s_jet_valid s_jets s_jet_mults s_jet_overflow}
    bcp_energy       {s_energy_valid s_energy_et s_energy_ex s_energy_ey s_energy_sat}
  }
  bcp_readout_pipe {
    pins             {rst_n}
    bcp_control      {s_xing_valid s_xing_bunch s_xing_seq s_xing_accept s_xing_event s_xing_commit
                      s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
    bcp_link_align   {s_aligned_valid s_aligned_index s_aligned_data s_aligned_bunch s_aligned_seq
                      s_aligned_status s_aligned_strip_data s_aligned_strip_status}
    bcp_tower_map    {s_row_valid s_row_zeroed s_row_enable s_row_map_version}
    bcp_strip_map    {s_strip_row_valid s_strip_row_zeroed s_strip_row_enable s_strip_row_map_version}
    bcp_out_format   {s_result_data s_result_valid s_result_sof s_result_seq s_jet_data s_jet_valid s_jet_sof}
    bcp_derand       {s_acc_resp_valid s_acc_resp_slot s_acc_resp_keep}
    bcp_side_merge   {s_side_data s_side_valid s_side_sof s_side_seq}
  }
  bcp_derand {
    pins             {rst_n m_axis_tready}
    bcp_readout_pipe {s_acc_valid s_acc_event s_acc_bunch s_acc_ntower s_acc_nstrip s_acc_nresult s_acc_njet s_acc_nside
                      s_tcopy_valid s_tcopy_slot s_tcopy_index s_tcopy_empty s_tcopy_data
                      s_rcopy_valid s_rcopy_slot s_rcopy_index s_rcopy_empty s_rcopy_data
                      s_jcopy_valid s_jcopy_slot s_jcopy_index s_jcopy_empty s_jcopy_data
                      s_scopy_valid s_scopy_slot s_scopy_index s_scopy_empty s_scopy_data
                      s_xcopy_valid s_xcopy_slot s_xcopy_index s_xcopy_empty s_xcopy_data
                      s_cfg_ntower_active s_cfg_nresult_active s_cfg_ntower_shadow s_cfg_nresult_shadow
                      s_cfg_njet_active s_cfg_njet_shadow s_cfg_nstrip_active s_cfg_nstrip_shadow
                      s_cfg_nside_active s_cfg_nside_shadow}
    bcp_control      {commit_armed s_reg_addr s_reg_wdata s_reg_write s_reg_read s_reg_sel}
  }
  bcp_side_merge {
    pins             {rst_n}
    bcp_side_align   {s_valid s_index s_data s_used s_list_objects s_list_mults s_list_overflow
                      s_list_tree_error s_list_enable s_bunch s_seq s_token}
    bcp_control      {s_delay_change}
  }
}

# Synthesis returns the design as an object and the router as its name.
set design [current_design]
catch {set design [get_name $design]}

# The whole chip has only chip pins. In a unit, a listed port that is missing
# or a data input that the table lacks stops the run, so that no input goes
# without a hold check.
if {$design eq "bcp_top"} {
  set_input_delay -clock clk -min $chip_pins $data_inputs
} elseif {![dict exists $drivers $design]} {
  error "no input drivers listed for $design"
} else {
  dict for {sources names} [dict get $drivers $design] {
    set earliest {}
    foreach source $sources {
      if {$source eq "pins"} {
        lappend earliest $chip_pins
      } else {
        lappend earliest [expr {[dict get $insertion $source] - $skew_margin + $clock_to_output}]
      }
    }
    set delay [lindex [lsort -real $earliest] 0]
    foreach name $names {
      set ports [get_ports -quiet $name]
      if {[llength $ports] == 0} { error "$design has no input $name" }
      set_input_delay -clock clk -min $delay $ports
      foreach port $ports { set covered([get_full_name $port]) $delay }
    }
  }
  foreach port $data_inputs {
    if {![info exists covered([get_full_name $port])]} { error "$design input [get_full_name $port] has no driver" }
  }
}
