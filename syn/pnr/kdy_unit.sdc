# Keady-VPU unit layout constraints

# Clock at 400 MHz
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Name the unit
# Synthesis and the layout flow both export PNR_UNIT, so the same file
# serves every unit.
if {![info exists ::env(PNR_UNIT)]} {
  error "kdy_unit.sdc: PNR_UNIT is not set"
}
set unit $::env(PNR_UNIT)

# Ports of the whole block
# These unit ports are also ports of kdy_vpu and keep the budgets of the
# whole design: 30% of the period on inputs, 40% on outputs.
set block_port_patterns {
  dsp_valid_i dsp_ready_o dsp_insn_i dsp_rs1_i dsp_rs2_i dsp_priv_i
  dsp_xlate_i dsp_asid_i dsp_sum_i dsp_mxr_i dsp_frm_i kill_i
  rsp_* ptw_* qry_* m_axi_* berr_*
}
set block_input_share  0.30
set block_output_share 0.40

# Ports between units
# Every net between two units is split at one point, given below as the
# share of the period that the sending unit uses from its clock edge. The
# sender's output delay is the rest of the period and the receiver's input
# delay is the share, so the two sides together fill exactly one period.
#
# The split points come from the port timing of every unit synthesized
# alone at the slow corner (syn/pnr/budget.py, see syn/pnr/README.rst).
# For each net the latest time that the sender's logic needs and the time
# that the receiver's logic needs are found, following paths that pass
# through a unit from port to port and the 30% and 40% budgets of the block
# ports, and the net is split in the middle of the slack between them.
# Split points, written by syn/pnr/budget.py
# Unit, port and sender's share
set crossing_split {
  kdy_adr  adr_req_be_o             0.27
  kdy_ldu  adr_req_be_i             0.27
  kdy_stu  adr_req_be_i             0.27
  kdy_adr  adr_req_dst_off_o        0.51
  kdy_ldu  adr_req_dst_off_i        0.51
  kdy_stu  adr_req_dst_off_i        0.51
  kdy_adr  adr_req_id_o             0.53
  kdy_ldu  adr_req_id_i             0.53
  kdy_stu  adr_req_id_i             0.53
  kdy_adr  adr_req_last_o           0.56
  kdy_ldu  adr_req_last_i           0.56
  kdy_stu  adr_req_last_i           0.56
  kdy_adr  adr_req_line_o           0.31
  kdy_ldu  adr_req_line_i           0.31
  kdy_stu  adr_req_line_i           0.31
  kdy_adr  adr_req_pitch_o          0.53
  kdy_ldu  adr_req_pitch_i          0.53
  kdy_stu  adr_req_pitch_i          0.53
  kdy_adr  adr_req_rev_o            0.50
  kdy_ldu  adr_req_rev_i            0.50
  kdy_stu  adr_req_rev_i            0.50
  kdy_adr  adr_req_store_o          0.36
  kdy_ldu  adr_req_store_i          0.36
  kdy_stu  adr_req_store_i          0.36
  kdy_adr  adr_req_valid_o          0.39
  kdy_ldu  adr_req_valid_i          0.39
  kdy_stu  adr_req_valid_i          0.39
  kdy_adr  adr_src_upd_id_o         0.40
  kdy_seq  adr_src_upd_id_i         0.40
  kdy_adr  adr_src_upd_prog_o       0.42
  kdy_seq  adr_src_upd_prog_i       0.42
  kdy_adr  adr_src_upd_valid_o      0.40
  kdy_seq  adr_src_upd_valid_i      0.40
  kdy_adr  adr_xlt_cause_o          0.58
  kdy_seq  adr_xlt_cause_i          0.58
  kdy_adr  adr_xlt_done_o           0.57
  kdy_dsp  adr_xlt_done_i           0.57
  kdy_seq  adr_xlt_done_i           0.57
  kdy_adr  adr_xlt_elem_o           0.57
  kdy_dsp  adr_xlt_elem_i           0.57
  kdy_seq  adr_xlt_elem_i           0.57
  kdy_adr  adr_xlt_id_o             0.43
  kdy_seq  adr_xlt_id_i             0.43
  kdy_adr  adr_xlt_trap_o           0.50
  kdy_dsp  adr_xlt_trap_i           0.50
  kdy_seq  adr_xlt_trap_i           0.50
  kdy_adr  adr_xlt_trim_o           0.57
  kdy_dsp  adr_xlt_trim_i           0.57
  kdy_seq  adr_xlt_trim_i           0.57
  kdy_adr  adr_xlt_tval_o           0.57
  kdy_seq  adr_xlt_tval_i           0.57
  kdy_alu  alu_done_id_o            0.43
  kdy_seq  alu_done_id_i            0.43
  kdy_alu  alu_done_valid_o         0.81
  kdy_seq  alu_done_valid_i         0.81
  kdy_alu  alu_done_vxsat_o         0.50
  kdy_seq  alu_done_vxsat_i         0.50
  kdy_alu  alu_dst_upd_id_o         0.39
  kdy_seq  alu_dst_upd_id_i         0.39
  kdy_alu  alu_dst_upd_prog_o       0.42
  kdy_seq  alu_dst_upd_prog_i       0.42
  kdy_alu  alu_dst_upd_valid_o      0.73
  kdy_seq  alu_dst_upd_valid_i      0.73
  kdy_alu  alu_room_o               0.23
  kdy_dsp  alu_room_i               0.23
  kdy_alu  alu_src_upd_id_o         0.49
  kdy_seq  alu_src_upd_id_i         0.49
  kdy_alu  alu_src_upd_prog_o       0.53
  kdy_seq  alu_src_upd_prog_i       0.53
  kdy_alu  alu_src_upd_valid_o      0.75
  kdy_seq  alu_src_upd_valid_i      0.75
  kdy_axi  axi_ar_ready_o           0.48
  kdy_ldu  axi_ar_ready_i           0.48
  kdy_axi  axi_aw_ready_o           0.39
  kdy_stu  axi_aw_ready_i           0.39
  kdy_axi  axi_b_done_o             0.58
  kdy_stu  axi_b_done_i             0.58
  kdy_axi  axi_rd_data_o            0.53
  kdy_ldu  axi_rd_data_i            0.53
  kdy_axi  axi_rd_last_o            0.33
  kdy_ldu  axi_rd_last_i            0.33
  kdy_axi  axi_rd_valid_o           0.22
  kdy_ldu  axi_rd_valid_i           0.22
  kdy_axi  axi_w_ready_o            0.41
  kdy_stu  axi_w_ready_i            0.41
  kdy_adr  adr_chk_eg_o             0.19
  kdy_adr  adr_idx_chk_eg_o         0.19
  kdy_alu  alu_chk_eg_o             0.19
  kdy_fpu  fpu_chk_eg_o             0.19
  kdy_ldu  ldu_chk_eg_o             0.19
  kdy_prm  prm_chk_eg_o             0.19
  kdy_seq  chk_eg_i                 0.19
  kdy_stu  stu_chk_eg_o             0.19
  kdy_adr  adr_chk_id_o             0.16
  kdy_alu  alu_chk_id_o             0.16
  kdy_fpu  fpu_chk_id_o             0.16
  kdy_ldu  ldu_chk_id_o             0.16
  kdy_prm  prm_chk_id_o             0.16
  kdy_seq  chk_id_i                 0.16
  kdy_stu  stu_chk_id_o             0.16
  kdy_adr  adr_chk_ok_i             0.40
  kdy_adr  adr_idx_chk_ok_i         0.40
  kdy_alu  alu_chk_ok_i             0.40
  kdy_fpu  fpu_chk_ok_i             0.40
  kdy_ldu  ldu_chk_ok_i             0.40
  kdy_prm  prm_chk_ok_i             0.40
  kdy_seq  chk_ok_o                 0.40
  kdy_stu  stu_chk_ok_i             0.40
  kdy_adr  adr_chk_valid_o          0.21
  kdy_adr  adr_idx_chk_valid_o      0.21
  kdy_alu  alu_chk_valid_o          0.21
  kdy_fpu  fpu_chk_valid_o          0.21
  kdy_ldu  ldu_chk_valid_o          0.21
  kdy_prm  prm_chk_valid_o          0.21
  kdy_seq  chk_valid_i              0.21
  kdy_stu  stu_chk_valid_o          0.21
  kdy_adr  adr_chk_write_o          0.12
  kdy_alu  alu_chk_write_o          0.12
  kdy_fpu  fpu_chk_write_o          0.12
  kdy_ldu  ldu_chk_write_o          0.12
  kdy_prm  prm_chk_write_o          0.12
  kdy_seq  chk_write_i              0.12
  kdy_stu  stu_chk_write_o          0.12
  kdy_adr  dsp_iss_bus_i            0.33
  kdy_alu  dsp_iss_bus_i            0.33
  kdy_dsp  dsp_iss_bus_o            0.33
  kdy_fpu  dsp_iss_bus_i            0.33
  kdy_ldu  dsp_iss_bus_i            0.33
  kdy_prm  dsp_iss_bus_i            0.33
  kdy_seq  dsp_iss_bus_i            0.33
  kdy_stu  dsp_iss_bus_i            0.33
  kdy_dsp  dsp_iss_rsp_cause_o      0.49
  kdy_seq  dsp_iss_rsp_cause_i      0.49
  kdy_dsp  dsp_iss_rsp_data_o       0.59
  kdy_seq  dsp_iss_rsp_data_i       0.59
  kdy_dsp  dsp_iss_rsp_kind_o       0.49
  kdy_seq  dsp_iss_rsp_kind_i       0.49
  kdy_dsp  dsp_iss_rsp_vstart_o     0.52
  kdy_seq  dsp_iss_rsp_vstart_i     0.52
  kdy_dsp  dsp_iss_valid_o          0.43
  kdy_seq  dsp_iss_valid_i          0.43
  kdy_dsp  dsp_pend_ld_o            0.65
  kdy_stu  dsp_pend_ld_i            0.65
  kdy_dsp  dsp_pend_st_o            0.65
  kdy_stu  dsp_pend_st_i            0.65
  kdy_adr  dsp_sfence_i             0.64
  kdy_dsp  dsp_sfence_o             0.64
  kdy_fpu  fpu_age_id_o             0.32
  kdy_seq  fpu_age_id_i             0.32
  kdy_fpu  fpu_age_ok_i             0.47
  kdy_seq  fpu_age_ok_o             0.47
  kdy_fpu  fpu_done_fflags_o        0.50
  kdy_seq  fpu_done_fflags_i        0.50
  kdy_fpu  fpu_done_id_o            0.42
  kdy_seq  fpu_done_id_i            0.42
  kdy_fpu  fpu_done_valid_o         0.81
  kdy_seq  fpu_done_valid_i         0.81
  kdy_fpu  fpu_dst_upd_id_o         0.40
  kdy_seq  fpu_dst_upd_id_i         0.40
  kdy_fpu  fpu_dst_upd_prog_o       0.42
  kdy_seq  fpu_dst_upd_prog_i       0.42
  kdy_fpu  fpu_dst_upd_valid_o      0.75
  kdy_seq  fpu_dst_upd_valid_i      0.75
  kdy_fpu  fpu_prm_req_ready_o      0.54
  kdy_prm  fpu_prm_req_ready_i      0.54
  kdy_fpu  fpu_prm_rsp_data_o       0.60
  kdy_prm  fpu_prm_rsp_data_i       0.60
  kdy_fpu  fpu_prm_rsp_flags_o      0.59
  kdy_prm  fpu_prm_rsp_flags_i      0.59
  kdy_fpu  fpu_prm_rsp_valid_o      0.48
  kdy_prm  fpu_prm_rsp_valid_i      0.48
  kdy_dsp  fpu_room_i               0.23
  kdy_fpu  fpu_room_o               0.23
  kdy_fpu  fpu_src_upd_id_o         0.48
  kdy_seq  fpu_src_upd_id_i         0.48
  kdy_fpu  fpu_src_upd_prog_o       0.52
  kdy_seq  fpu_src_upd_prog_i       0.52
  kdy_fpu  fpu_src_upd_valid_o      0.77
  kdy_seq  fpu_src_upd_valid_i      0.77
  kdy_adr  adr_idle_o               0.39
  kdy_alu  alu_idle_o               0.39
  kdy_axi  axi_idle_o               0.39
  kdy_dsp  dsp_idle_o               0.39
  kdy_fpu  fpu_idle_o               0.39
  kdy_ldu  ldu_idle_o               0.39
  kdy_prm  prm_idle_o               0.39
  kdy_seq  seq_idle_o               0.39
  kdy_stu  stu_idle_o               0.39
  kdy_axi  ldu_ar_addr_i            0.51
  kdy_ldu  ldu_ar_addr_o            0.51
  kdy_axi  ldu_ar_len_i             0.49
  kdy_ldu  ldu_ar_len_o             0.49
  kdy_axi  ldu_ar_prot_i            0.50
  kdy_ldu  ldu_ar_prot_o            0.50
  kdy_axi  ldu_ar_size_i            0.51
  kdy_ldu  ldu_ar_size_o            0.51
  kdy_axi  ldu_ar_valid_i           0.40
  kdy_ldu  ldu_ar_valid_o           0.40
  kdy_ldu  ldu_done_id_o            0.49
  kdy_seq  ldu_done_id_i            0.49
  kdy_ldu  ldu_done_valid_o         0.48
  kdy_seq  ldu_done_valid_i         0.48
  kdy_ldu  ldu_dst_upd_id_o         0.44
  kdy_seq  ldu_dst_upd_id_i         0.44
  kdy_ldu  ldu_dst_upd_prog_o       0.54
  kdy_seq  ldu_dst_upd_prog_i       0.54
  kdy_ldu  ldu_dst_upd_valid_o      0.78
  kdy_seq  ldu_dst_upd_valid_i      0.78
  kdy_ldu  ldu_lrq_gen_o            0.22
  kdy_stu  ldu_lrq_gen_i            0.22
  kdy_ldu  ldu_lrq_line_o           0.28
  kdy_stu  ldu_lrq_line_i           0.28
  kdy_ldu  ldu_lrq_prev_o           0.42
  kdy_stu  ldu_lrq_prev_i           0.42
  kdy_ldu  ldu_lrq_valid_o          0.31
  kdy_stu  ldu_lrq_valid_i          0.31
  kdy_axi  ldu_rd_ready_i           0.42
  kdy_ldu  ldu_rd_ready_o           0.42
  kdy_adr  ldu_req_ready_i          0.43
  kdy_ldu  ldu_req_ready_o          0.43
  kdy_dsp  ldu_room_i               0.24
  kdy_ldu  ldu_room_o               0.24
  kdy_prm  prm_age_id_o             0.43
  kdy_seq  prm_age_id_i             0.43
  kdy_prm  prm_age_ok_i             0.55
  kdy_seq  prm_age_ok_o             0.55
  kdy_prm  prm_done_fflags_o        0.50
  kdy_seq  prm_done_fflags_i        0.50
  kdy_prm  prm_done_id_o            0.37
  kdy_seq  prm_done_id_i            0.37
  kdy_prm  prm_done_scalar_o        0.50
  kdy_seq  prm_done_scalar_i        0.50
  kdy_prm  prm_done_valid_o         0.74
  kdy_seq  prm_done_valid_i         0.74
  kdy_prm  prm_dst_upd_id_o         0.41
  kdy_seq  prm_dst_upd_id_i         0.41
  kdy_prm  prm_dst_upd_prog_o       0.43
  kdy_seq  prm_dst_upd_prog_i       0.43
  kdy_prm  prm_dst_upd_valid_o      0.75
  kdy_seq  prm_dst_upd_valid_i      0.75
  kdy_fpu  prm_fpu_req_a_i          0.58
  kdy_prm  prm_fpu_req_a_o          0.58
  kdy_fpu  prm_fpu_req_b_i          0.49
  kdy_prm  prm_fpu_req_b_o          0.49
  kdy_fpu  prm_fpu_req_dbl_i        0.57
  kdy_prm  prm_fpu_req_dbl_o        0.57
  kdy_fpu  prm_fpu_req_op_i         0.59
  kdy_prm  prm_fpu_req_op_o         0.59
  kdy_fpu  prm_fpu_req_rm_i         0.50
  kdy_prm  prm_fpu_req_rm_o         0.50
  kdy_fpu  prm_fpu_req_valid_i      0.39
  kdy_prm  prm_fpu_req_valid_o      0.39
  kdy_dsp  prm_room_i               0.23
  kdy_prm  prm_room_o               0.23
  kdy_prm  prm_src_upd_id_o         0.36
  kdy_seq  prm_src_upd_id_i         0.36
  kdy_prm  prm_src_upd_prog_o       0.39
  kdy_seq  prm_src_upd_prog_i       0.39
  kdy_prm  prm_src_upd_valid_o      0.38
  kdy_seq  prm_src_upd_valid_i      0.38
  kdy_adr  seq_adr_valid_i          0.56
  kdy_seq  seq_adr_valid_o          0.56
  kdy_alu  seq_alu_valid_i          0.49
  kdy_seq  seq_alu_valid_o          0.49
  kdy_fpu  seq_fpu_valid_i          0.54
  kdy_seq  seq_fpu_valid_o          0.54
  kdy_dsp  seq_ift_empty_i          0.23
  kdy_seq  seq_ift_empty_o          0.23
  kdy_dsp  seq_ift_room_i           0.24
  kdy_seq  seq_ift_room_o           0.24
  kdy_adr  seq_iss_id_i             0.51
  kdy_alu  seq_iss_id_i             0.51
  kdy_fpu  seq_iss_id_i             0.51
  kdy_ldu  seq_iss_id_i             0.51
  kdy_prm  seq_iss_id_i             0.51
  kdy_seq  seq_iss_id_o             0.51
  kdy_stu  seq_iss_id_i             0.51
  kdy_ldu  seq_ldu_valid_i          0.61
  kdy_seq  seq_ldu_valid_o          0.61
  kdy_prm  seq_prm_valid_i          0.54
  kdy_seq  seq_prm_valid_o          0.54
  kdy_dsp  seq_rq_room_i            0.29
  kdy_seq  seq_rq_room_o            0.29
  kdy_seq  seq_stu_valid_o          0.63
  kdy_stu  seq_stu_valid_i          0.63
  kdy_dsp  seq_vxsat_set_i          0.85
  kdy_seq  seq_vxsat_set_o          0.85
  kdy_axi  stu_aw_addr_i            0.51
  kdy_stu  stu_aw_addr_o            0.51
  kdy_axi  stu_aw_len_i             0.53
  kdy_stu  stu_aw_len_o             0.53
  kdy_axi  stu_aw_prot_i            0.51
  kdy_stu  stu_aw_prot_o            0.51
  kdy_axi  stu_aw_valid_i           0.27
  kdy_stu  stu_aw_valid_o           0.27
  kdy_seq  stu_done_id_i            0.49
  kdy_stu  stu_done_id_o            0.49
  kdy_seq  stu_done_valid_i         0.48
  kdy_stu  stu_done_valid_o         0.48
  kdy_adr  stu_req_ready_i          0.35
  kdy_stu  stu_req_ready_o          0.35
  kdy_dsp  stu_room_i               0.25
  kdy_stu  stu_room_o               0.25
  kdy_seq  stu_src_upd_id_i         0.44
  kdy_stu  stu_src_upd_id_o         0.44
  kdy_seq  stu_src_upd_prog_i       0.41
  kdy_stu  stu_src_upd_prog_o       0.41
  kdy_seq  stu_src_upd_valid_i      0.44
  kdy_stu  stu_src_upd_valid_o      0.44
  kdy_dsp  stu_stt_empty_i          0.24
  kdy_stu  stu_stt_empty_o          0.24
  kdy_ldu  stu_stt_gen_i            0.22
  kdy_stu  stu_stt_gen_o            0.22
  kdy_ldu  stu_stt_line_i           0.30
  kdy_stu  stu_stt_line_o           0.30
  kdy_ldu  stu_stt_valid_i          0.32
  kdy_stu  stu_stt_valid_o          0.32
  kdy_axi  stu_w_data_i             0.63
  kdy_stu  stu_w_data_o             0.63
  kdy_axi  stu_w_last_i             0.49
  kdy_stu  stu_w_last_o             0.49
  kdy_axi  stu_w_strb_i             0.59
  kdy_stu  stu_w_strb_o             0.59
  kdy_axi  stu_w_valid_i            0.42
  kdy_stu  stu_w_valid_o            0.42
  kdy_adr  adr_rd_data_i            0.24
  kdy_alu  alu_rd_data_i            0.24
  kdy_fpu  fpu_rd_data_i            0.24
  kdy_prm  prm_rd_data_i            0.24
  kdy_stu  stu_rd_data_i            0.24
  kdy_vrf  vrf_rd_data_o            0.24
  kdy_adr  adr_rd_eg_o              0.22
  kdy_alu  alu_rd_eg_o              0.22
  kdy_fpu  fpu_rd_eg_o              0.22
  kdy_prm  prm_rd_eg_o              0.22
  kdy_stu  stu_rd_eg_o              0.22
  kdy_vrf  vrf_rd_eg_i              0.22
  kdy_adr  adr_rd_gnt_i             0.64
  kdy_alu  alu_rd_gnt_i             0.64
  kdy_fpu  fpu_rd_gnt_i             0.64
  kdy_prm  prm_rd_gnt_i             0.64
  kdy_stu  stu_rd_gnt_i             0.64
  kdy_vrf  vrf_rd_gnt_o             0.64
  kdy_adr  adr_rd_req_o             0.42
  kdy_alu  alu_rd_req_o             0.42
  kdy_fpu  fpu_rd_req_o             0.42
  kdy_prm  prm_rd_req_o             0.42
  kdy_stu  stu_rd_req_o             0.42
  kdy_vrf  vrf_rd_req_i             0.42
  kdy_adr  vrf_v0_i                 0.20
  kdy_alu  vrf_v0_i                 0.20
  kdy_fpu  vrf_v0_i                 0.20
  kdy_prm  vrf_v0_i                 0.20
  kdy_vrf  vrf_v0_o                 0.20
  kdy_alu  alu_wr_be_o              0.56
  kdy_fpu  fpu_wr_be_o              0.56
  kdy_ldu  ldu_wr_be_o              0.56
  kdy_prm  prm_wr_be_o              0.56
  kdy_vrf  vrf_wr_be_i              0.56
  kdy_alu  alu_wr_data_o            0.58
  kdy_fpu  fpu_wr_data_o            0.58
  kdy_ldu  ldu_wr_data_o            0.58
  kdy_prm  prm_wr_data_o            0.58
  kdy_vrf  vrf_wr_data_i            0.58
  kdy_alu  alu_wr_eg_o              0.18
  kdy_fpu  fpu_wr_eg_o              0.18
  kdy_ldu  ldu_wr_eg_o              0.18
  kdy_prm  prm_wr_eg_o              0.18
  kdy_vrf  vrf_wr_eg_i              0.18
  kdy_alu  alu_wr_gnt_i             0.61
  kdy_fpu  fpu_wr_gnt_i             0.61
  kdy_ldu  ldu_wr_gnt_i             0.61
  kdy_prm  prm_wr_gnt_i             0.61
  kdy_vrf  vrf_wr_gnt_o             0.61
  kdy_alu  alu_wr_req_o             0.42
  kdy_fpu  fpu_wr_req_o             0.42
  kdy_ldu  ldu_wr_req_o             0.42
  kdy_prm  prm_wr_req_o             0.42
  kdy_vrf  vrf_wr_req_i             0.42
}
# End of split points

# Minimum delays between units
# Both ends of a crossing sit behind the same balanced clock tree, so the
# data at the boundary changes no earlier than the sender's insertion delay
# and clock-to-output. The sender must hold its outputs for 4% of the period
# (100 ps, about the insertion delay at the fast corner) after the edge, and
# the receiver may count on that, so the two minimum budgets cancel exactly
# as the maximum ones add up to the period.
set crossing_hold_share 0.04

# Ports of the arithmetic sub-blocks
# kdy_mul, kdy_div and kdy_fpu_div take their requests straight from pipe
# registers and their results pass a write select, so they keep 10% in
# front and 20% behind. The FMA lane is driven through the sign and
# NaN-boxing muxes and feeds the write-back merge, so it keeps 30% and 40%.
# Their minimum budgets are those of a crossing between units.
set sub_block_shares {
  kdy_mul     {0.10 0.20}
  kdy_div     {0.10 0.20}
  kdy_fpu_div {0.10 0.20}
  kdy_fpu_fma {0.30 0.40}
}

# Return the sender's share for one port of a crossing
proc crossing_share {unit port_name} {
  global crossing_split
  regsub {\[.*$} $port_name {} bus
  foreach {split_unit split_port share} $crossing_split {
    if {$split_unit eq $unit && $split_port eq $bus} {
      return $share
    }
  }
  error "kdy_unit.sdc: no split point for $unit $bus"
}

# Tell whether a port is a port of the whole block
proc is_block_port {port_name} {
  global block_port_patterns
  regsub {\[.*$} $port_name {} stem
  foreach pattern $block_port_patterns {
    if {[string match $pattern $stem]} {
      return 1
    }
  }
  return 0
}

# Group the ports by their delay as a share of the period
set input_groups [dict create]
set output_groups [dict create]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk_i" || $name eq "rst_ni"} {
    continue
  }
  if {[dict exists $sub_block_shares $unit]} {
    set share [lindex [dict get $sub_block_shares $unit] 0]
    set hold_share $crossing_hold_share
  } elseif {[is_block_port $name]} {
    set share $block_input_share
    set hold_share 0
  } else {
    set share [crossing_share $unit $name]
    set hold_share $crossing_hold_share
  }
  dict lappend input_groups [list $share $hold_share] $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[dict exists $sub_block_shares $unit]} {
    set share [lindex [dict get $sub_block_shares $unit] 1]
    set hold_share [expr {-$crossing_hold_share}]
  } elseif {[is_block_port $name]} {
    set share $block_output_share
    set hold_share 0
  } else {
    set share [expr {1.0 - [crossing_share $unit $name]}]
    set hold_share [expr {-$crossing_hold_share}]
  }
  dict lappend output_groups [list $share $hold_share] $port
}

# Apply maximum and minimum port delays
dict for {shares ports} $input_groups {
  lassign $shares share hold_share
  set_input_delay -max [expr {$share * $clock_period}] -clock clk_i $ports
  set_input_delay -min [expr {$hold_share * $clock_period}] -clock clk_i $ports
}
dict for {shares ports} $output_groups {
  lassign $shares share hold_share
  set_output_delay -max [expr {$share * $clock_period}] -clock clk_i $ports
  set_output_delay -min [expr {$hold_share * $clock_period}] -clock clk_i $ports
}

# Leave the reset to layout
# rst_ni reaches every flop unbuffered until placement builds its tree, so
# it is not timed before then. The layout flow times its recovery from
# clock tree synthesis on.
set_false_path -from [get_ports rst_ni]

# Report the budgets
puts "kdy_unit.sdc: $unit, [dict size $input_groups] input and [dict size $output_groups] output budgets"
