# Skomer-HTM unit constraints for layout, in picoseconds

# Clock and budgets of the top (skh_top.sdc)
set clock_period 1875
set io_max_fraction 0.6

# Minimum port delays of a real neighbour at the fast corner (BC). The least
# CLK to QN delay of DFFHQNx1_ASAP7_75t_R in asap7sc7p5t_SEQ_RVT_FF_nldm_220123
# is 32.2 ps, so an input may change 30 ps after the edge. The same cell's
# hold time on D is 12.3 to 15.3 ps at clock and data slews of 20 to 40 ps,
# so an output must hold for 15 ps, which is an output delay of -15 ps.
set io_min_input_delay 30
set io_min_output_delay -15

# A port between two units is crossed by logic of both sides within one cycle,
# and some ports pass straight through a unit into a third (the memory port's
# arbitration from tx_req_op_i to wk_req_ready_o, for example). So we give
# each side of such a port 30% of the period outside the unit, which leaves
# 40% for a path through it. With the top's 60% on both sides a path through
# a unit could never meet timing.
set unit_max_fraction 0.3

# Ports of the unit that are ports of skh_top keep the top's budgets. Other
# units use some of the same names inside (skh_fair has snp_line_i, for
# example), so we list them by unit. A port that a top port reaches through
# at most a gate counts as one (ev_shoot_i of skh_csr, and req_acc_i of an L1
# TLB, which is a mux on dtlb_req_store_i).
set chip_ports [dict create \
  skh_mport {
    req_valid_o req_credit_i req_op_o req_addr_o req_src_o req_txid_o
    wdat_valid_o wdat_credit_i wdat_data_o wdat_be_o wdat_last_o
    rsp_valid_i rsp_op_i rsp_txid_i rsp_data_i rsp_beat_i rsp_err_i
    snp_valid_i snp_credit_o snp_op_i snp_line_i snp_src_i snp_id_i
    srsp_valid_o srsp_id_o srsp_resp_o srsp_data_o srsp_beat_o link_active_o
  } \
  skh_shoot {
    sd_req_valid_i sd_req_ready_o sd_req_type_i sd_req_virt_i sd_req_vmid_i
    sd_req_asid_i sd_req_addr_i sd_ack_valid_o sd_ack_err_o
  } \
  skh_csr {
    psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
    prdata_o pready_o pslverr_o irq_o ev_shoot_i
  } \
  skh_txctl {
    txop_valid_i txop_ready_o txop_op_i txop_code_i txop_rsp_valid_o
    txop_rsp_status_o txop_rsp_depth_o txab_valid_o txab_reason_o txab_code_o
    txab_retry_o txab_token_o ctx_v_i ctx_vmid_i
  } \
  skh_l1tlb {
    itlb_req_valid_i itlb_req_ready_o itlb_req_vaddr_i itlb_req_tx_i
    itlb_req_tag_i itlb_rsp_valid_o itlb_rsp_tag_o itlb_rsp_paddr_o
    itlb_rsp_fault_o itlb_rsp_gpa_o itlb_rsp_aborted_o
    dtlb_req_valid_i dtlb_req_ready_o dtlb_req_vaddr_i dtlb_req_store_i
    dtlb_req_tx_i dtlb_req_tag_i dtlb_rsp_valid_o dtlb_rsp_tag_o
    dtlb_rsp_paddr_o dtlb_rsp_fault_o dtlb_rsp_gpa_o dtlb_rsp_aborted_o
    ctx_i
  } \
  skh_l1tlb_tlb {
    req_valid_i req_ready_o req_vaddr_i req_acc_i req_tx_i req_tag_i
    rsp_valid_o rsp_tag_o rsp_paddr_o rsp_fault_o rsp_gpa_o rsp_aborted_o
  } \
  skh_txset {
    txa_req_valid_i txa_req_ready_o txa_req_store_i txa_req_addr_i
    txa_req_size_i txa_req_wdata_i txa_req_mask_i txa_req_tag_i
    txa_rsp_valid_o txa_rsp_tag_o txa_rsp_status_o txa_rsp_rdata_o
  }]
# Synthesis gives the design as an object and the router as its name
set unit [current_design]
if {![dict exists $chip_ports $unit]} {
  catch {set unit [get_name $unit]}
}
set unit_chip_ports {}
if {[dict exists $chip_ports $unit]} {
  set unit_chip_ports [dict get $chip_ports $unit]
}

set chip_max_delay [expr {$clock_period * $io_max_fraction}]
set unit_max_delay [expr {$clock_period * $unit_max_fraction}]

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min_input_delay $data_inputs
set_input_delay -clock clk -max $unit_max_delay $data_inputs
set_output_delay -clock clk -min $io_min_output_delay [all_outputs]
set_output_delay -clock clk -max $unit_max_delay [all_outputs]

foreach name $unit_chip_ports {
  set chip_port [get_ports -quiet $name]
  if {[llength $chip_port] == 0} {
    continue
  }
  if {[string match *_i $name]} {
    set_input_delay -clock clk -max $chip_max_delay $chip_port
  } else {
    set_output_delay -clock clk -max $chip_max_delay $chip_port
  }
}

# Reset
# rst_n comes from the last flop of the top's synchronizer, outside the unit,
# and drives the asynchronous pins here. It keeps the input delays of any
# other port between units, so the router times its recovery and removal.
