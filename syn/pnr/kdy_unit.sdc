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
# ports, and the net is split in the middle of the slack between them. A
# net that has slack between the splits of the nets next to it is then
# split in the middle of that slack instead. Otherwise a net beside a chain
# of units that overruns the period is held to the time required at the
# far end of the chain. Every path that starts or ends at a unit port is
# counted 91.5 ps longer than in the netlist: 75 ps for the port buffers
# and the wire across the unit that layout adds, and 16.5 ps for the
# reference register's spread between early and late clock arrival. Split
# points are kept to 0.2% of the period (5 ps).
# Split points, written by syn/pnr/budget.py
# Unit, port and sender's share
set crossing_split {
  kdy_adr  adr_pf_line_o            0.504
  kdy_axi  adr_pf_line_i            0.504
  kdy_adr  adr_pf_priv_o            0.504
  kdy_axi  adr_pf_priv_i            0.504
  kdy_adr  adr_pf_valid_o           0.466
  kdy_axi  adr_pf_valid_i           0.466
  kdy_adr  adr_pfq_take_o           0.736
  kdy_pfu  adr_pfq_take_i           0.736
  kdy_adr  adr_req_be_o             0.188
  kdy_ldu  adr_req_be_i             0.188
  kdy_stu  adr_req_be_i             0.188
  kdy_adr  adr_req_dst_off_o        0.374
  kdy_ldu  adr_req_dst_off_i        0.374
  kdy_stu  adr_req_dst_off_i        0.374
  kdy_adr  adr_req_id_o             0.548
  kdy_ldu  adr_req_id_i             0.548
  kdy_stu  adr_req_id_i             0.548
  kdy_adr  adr_req_last_o           0.492
  kdy_ldu  adr_req_last_i           0.492
  kdy_stu  adr_req_last_i           0.492
  kdy_adr  adr_req_line_o           0.248
  kdy_ldu  adr_req_line_i           0.248
  kdy_stu  adr_req_line_i           0.248
  kdy_adr  adr_req_pitch_o          0.424
  kdy_ldu  adr_req_pitch_i          0.424
  kdy_stu  adr_req_pitch_i          0.424
  kdy_adr  adr_req_rev_o            0.358
  kdy_ldu  adr_req_rev_i            0.358
  kdy_stu  adr_req_rev_i            0.358
  kdy_adr  adr_req_store_o          0.354
  kdy_ldu  adr_req_store_i          0.354
  kdy_stu  adr_req_store_i          0.354
  kdy_adr  adr_req_valid_o          0.350
  kdy_ldu  adr_req_valid_i          0.350
  kdy_stu  adr_req_valid_i          0.350
  kdy_adr  adr_src_upd_id_o         0.396
  kdy_seq  adr_src_upd_id_i         0.396
  kdy_adr  adr_src_upd_prog_o       0.422
  kdy_seq  adr_src_upd_prog_i       0.422
  kdy_adr  adr_src_upd_valid_o      0.404
  kdy_seq  adr_src_upd_valid_i      0.404
  kdy_adr  adr_xlt_asid_o           0.512
  kdy_pfu  adr_xlt_asid_i           0.512
  kdy_adr  adr_xlt_cause_o          0.556
  kdy_seq  adr_xlt_cause_i          0.556
  kdy_adr  adr_xlt_done_o           0.646
  kdy_dsp  adr_xlt_done_i           0.646
  kdy_pfu  adr_xlt_done_i           0.646
  kdy_seq  adr_xlt_done_i           0.646
  kdy_adr  adr_xlt_elem_o           0.470
  kdy_dsp  adr_xlt_elem_i           0.470
  kdy_pfu  adr_xlt_elem_i           0.470
  kdy_seq  adr_xlt_elem_i           0.470
  kdy_adr  adr_xlt_id_o             0.426
  kdy_seq  adr_xlt_id_i             0.426
  kdy_adr  adr_xlt_mxr_o            0.508
  kdy_pfu  adr_xlt_mxr_i            0.508
  kdy_adr  adr_xlt_priv_o           0.510
  kdy_pfu  adr_xlt_priv_i           0.510
  kdy_adr  adr_xlt_sum_o            0.508
  kdy_pfu  adr_xlt_sum_i            0.508
  kdy_adr  adr_xlt_trap_o           0.484
  kdy_dsp  adr_xlt_trap_i           0.484
  kdy_pfu  adr_xlt_trap_i           0.484
  kdy_seq  adr_xlt_trap_i           0.484
  kdy_adr  adr_xlt_trim_o           0.472
  kdy_dsp  adr_xlt_trim_i           0.472
  kdy_pfu  adr_xlt_trim_i           0.472
  kdy_seq  adr_xlt_trim_i           0.472
  kdy_adr  adr_xlt_tval_o           0.586
  kdy_seq  adr_xlt_tval_i           0.586
  kdy_adr  adr_xlt_xlate_o          0.528
  kdy_pfu  adr_xlt_xlate_i          0.528
  kdy_alu  alu_done_id_o            0.420
  kdy_seq  alu_done_id_i            0.420
  kdy_alu  alu_done_valid_o         0.768
  kdy_seq  alu_done_valid_i         0.768
  kdy_alu  alu_done_vxsat_o         0.450
  kdy_seq  alu_done_vxsat_i         0.450
  kdy_alu  alu_dst_upd_id_o         0.374
  kdy_seq  alu_dst_upd_id_i         0.374
  kdy_alu  alu_dst_upd_prog_o       0.414
  kdy_seq  alu_dst_upd_prog_i       0.414
  kdy_alu  alu_dst_upd_valid_o      0.742
  kdy_seq  alu_dst_upd_valid_i      0.742
  kdy_alu  alu_room_o               0.226
  kdy_dsp  alu_room_i               0.226
  kdy_alu  alu_src_upd_id_o         0.484
  kdy_seq  alu_src_upd_id_i         0.484
  kdy_alu  alu_src_upd_prog_o       0.530
  kdy_seq  alu_src_upd_prog_i       0.530
  kdy_alu  alu_src_upd_valid_o      0.782
  kdy_seq  alu_src_upd_valid_i      0.782
  kdy_axi  axi_ar_ready_o           0.294
  kdy_ldu  axi_ar_ready_i           0.294
  kdy_axi  axi_aw_ready_o           0.278
  kdy_stu  axi_aw_ready_i           0.278
  kdy_axi  axi_b_done_o             0.576
  kdy_stu  axi_b_done_i             0.576
  kdy_adr  axi_pf_ready_i           0.354
  kdy_axi  axi_pf_ready_o           0.354
  kdy_axi  axi_rd_data_o            0.524
  kdy_ldu  axi_rd_data_i            0.524
  kdy_axi  axi_rd_last_o            0.218
  kdy_ldu  axi_rd_last_i            0.218
  kdy_axi  axi_rd_valid_o           0.190
  kdy_ldu  axi_rd_valid_i           0.190
  kdy_axi  axi_w_ready_o            0.282
  kdy_stu  axi_w_ready_i            0.282
  kdy_adr  adr_chk_eg_o             0.204
  kdy_adr  adr_idx_chk_eg_o         0.204
  kdy_alu  alu_chk_eg_o             0.204
  kdy_fpu  fpu_chk_eg_o             0.204
  kdy_ldu  ldu_chk_eg_o             0.204
  kdy_prm  prm_chk_eg_o             0.204
  kdy_seq  chk_eg_i                 0.204
  kdy_stu  stu_chk_eg_o             0.204
  kdy_adr  adr_chk_id_o             0.218
  kdy_alu  alu_chk_id_o             0.218
  kdy_fpu  fpu_chk_id_o             0.218
  kdy_ldu  ldu_chk_id_o             0.218
  kdy_prm  prm_chk_id_o             0.218
  kdy_seq  chk_id_i                 0.218
  kdy_stu  stu_chk_id_o             0.218
  kdy_adr  adr_chk_ok_i             0.404
  kdy_adr  adr_idx_chk_ok_i         0.404
  kdy_alu  alu_chk_ok_i             0.404
  kdy_fpu  fpu_chk_ok_i             0.404
  kdy_ldu  ldu_chk_ok_i             0.404
  kdy_prm  prm_chk_ok_i             0.404
  kdy_seq  chk_ok_o                 0.404
  kdy_stu  stu_chk_ok_i             0.404
  kdy_adr  adr_chk_valid_o          0.302
  kdy_adr  adr_idx_chk_valid_o      0.302
  kdy_alu  alu_chk_valid_o          0.302
  kdy_fpu  fpu_chk_valid_o          0.302
  kdy_ldu  ldu_chk_valid_o          0.302
  kdy_prm  prm_chk_valid_o          0.302
  kdy_seq  chk_valid_i              0.302
  kdy_stu  stu_chk_valid_o          0.302
  kdy_adr  adr_chk_write_o          0.142
  kdy_alu  alu_chk_write_o          0.142
  kdy_fpu  fpu_chk_write_o          0.142
  kdy_ldu  ldu_chk_write_o          0.142
  kdy_prm  prm_chk_write_o          0.142
  kdy_seq  chk_write_i              0.142
  kdy_stu  stu_chk_write_o          0.142
  kdy_adr  dsp_iss_bus_i            0.354
  kdy_alu  dsp_iss_bus_i            0.354
  kdy_dsp  dsp_iss_bus_o            0.354
  kdy_fpu  dsp_iss_bus_i            0.354
  kdy_ldu  dsp_iss_bus_i            0.354
  kdy_pfu  dsp_iss_bus_i            0.354
  kdy_prm  dsp_iss_bus_i            0.354
  kdy_seq  dsp_iss_bus_i            0.354
  kdy_stu  dsp_iss_bus_i            0.354
  kdy_dsp  dsp_iss_rsp_cause_o      0.470
  kdy_seq  dsp_iss_rsp_cause_i      0.470
  kdy_dsp  dsp_iss_rsp_data_o       0.602
  kdy_seq  dsp_iss_rsp_data_i       0.602
  kdy_dsp  dsp_iss_rsp_kind_o       0.466
  kdy_seq  dsp_iss_rsp_kind_i       0.466
  kdy_dsp  dsp_iss_rsp_vstart_o     0.522
  kdy_seq  dsp_iss_rsp_vstart_i     0.522
  kdy_dsp  dsp_iss_valid_o          0.456
  kdy_seq  dsp_iss_valid_i          0.456
  kdy_dsp  dsp_pend_ld_o            0.642
  kdy_stu  dsp_pend_ld_i            0.642
  kdy_dsp  dsp_pend_st_o            0.642
  kdy_stu  dsp_pend_st_i            0.642
  kdy_adr  dsp_pf_base_i            0.414
  kdy_dsp  dsp_pf_base_o            0.414
  kdy_dsp  dsp_pf_dist_o            0.372
  kdy_pfu  dsp_pf_dist_i            0.372
  kdy_adr  dsp_pf_en_i              0.364
  kdy_axi  dsp_pf_en_i              0.364
  kdy_dsp  dsp_pf_en_o              0.364
  kdy_pfu  dsp_pf_en_i              0.364
  kdy_adr  dsp_pf_flush_i           0.556
  kdy_axi  dsp_pf_flush_i           0.556
  kdy_dsp  dsp_pf_flush_o           0.556
  kdy_pfu  dsp_pf_flush_i           0.556
  kdy_adr  dsp_pf_size_i            0.378
  kdy_dsp  dsp_pf_size_o            0.378
  kdy_adr  dsp_sfence_i             0.538
  kdy_dsp  dsp_sfence_o             0.538
  kdy_fpu  fpu_age_id_o             0.228
  kdy_seq  fpu_age_id_i             0.228
  kdy_fpu  fpu_age_ok_i             0.508
  kdy_seq  fpu_age_ok_o             0.508
  kdy_fpu  fpu_done_fflags_o        0.498
  kdy_seq  fpu_done_fflags_i        0.498
  kdy_fpu  fpu_done_id_o            0.412
  kdy_seq  fpu_done_id_i            0.412
  kdy_fpu  fpu_done_valid_o         0.776
  kdy_seq  fpu_done_valid_i         0.776
  kdy_fpu  fpu_dst_upd_id_o         0.388
  kdy_seq  fpu_dst_upd_id_i         0.388
  kdy_fpu  fpu_dst_upd_prog_o       0.414
  kdy_seq  fpu_dst_upd_prog_i       0.414
  kdy_fpu  fpu_dst_upd_valid_o      0.766
  kdy_seq  fpu_dst_upd_valid_i      0.766
  kdy_fpu  fpu_prm_req_ready_o      0.512
  kdy_prm  fpu_prm_req_ready_i      0.512
  kdy_fpu  fpu_prm_rsp_data_o       0.596
  kdy_prm  fpu_prm_rsp_data_i       0.596
  kdy_fpu  fpu_prm_rsp_flags_o      0.542
  kdy_prm  fpu_prm_rsp_flags_i      0.542
  kdy_fpu  fpu_prm_rsp_valid_o      0.442
  kdy_prm  fpu_prm_rsp_valid_i      0.442
  kdy_dsp  fpu_room_i               0.228
  kdy_fpu  fpu_room_o               0.228
  kdy_fpu  fpu_src_upd_id_o         0.478
  kdy_seq  fpu_src_upd_id_i         0.478
  kdy_fpu  fpu_src_upd_prog_o       0.524
  kdy_seq  fpu_src_upd_prog_i       0.524
  kdy_fpu  fpu_src_upd_valid_o      0.792
  kdy_seq  fpu_src_upd_valid_i      0.792
  kdy_adr  adr_idle_o               0.396
  kdy_adr  adr_pf_idle_o            0.396
  kdy_alu  alu_idle_o               0.396
  kdy_axi  axi_idle_o               0.396
  kdy_dsp  dsp_idle_o               0.396
  kdy_fpu  fpu_idle_o               0.396
  kdy_ldu  ldu_idle_o               0.396
  kdy_pfu  pfu_idle_o               0.396
  kdy_prm  prm_idle_o               0.396
  kdy_seq  seq_idle_o               0.396
  kdy_stu  stu_idle_o               0.396
  kdy_axi  ldu_ar_addr_i            0.512
  kdy_ldu  ldu_ar_addr_o            0.512
  kdy_axi  ldu_ar_len_i             0.502
  kdy_ldu  ldu_ar_len_o             0.502
  kdy_axi  ldu_ar_prot_i            0.502
  kdy_ldu  ldu_ar_prot_o            0.502
  kdy_axi  ldu_ar_size_i            0.510
  kdy_ldu  ldu_ar_size_o            0.510
  kdy_axi  ldu_ar_valid_i           0.382
  kdy_ldu  ldu_ar_valid_o           0.382
  kdy_ldu  ldu_done_id_o            0.480
  kdy_seq  ldu_done_id_i            0.480
  kdy_ldu  ldu_done_valid_o         0.480
  kdy_seq  ldu_done_valid_i         0.480
  kdy_ldu  ldu_dst_upd_id_o         0.444
  kdy_seq  ldu_dst_upd_id_i         0.444
  kdy_ldu  ldu_dst_upd_prog_o       0.514
  kdy_seq  ldu_dst_upd_prog_i       0.514
  kdy_ldu  ldu_dst_upd_valid_o      0.754
  kdy_seq  ldu_dst_upd_valid_i      0.754
  kdy_ldu  ldu_lrq_gen_o            0.282
  kdy_stu  ldu_lrq_gen_i            0.282
  kdy_ldu  ldu_lrq_line_o           0.306
  kdy_stu  ldu_lrq_line_i           0.306
  kdy_ldu  ldu_lrq_prev_o           0.414
  kdy_stu  ldu_lrq_prev_i           0.414
  kdy_ldu  ldu_lrq_valid_o          0.346
  kdy_stu  ldu_lrq_valid_i          0.346
  kdy_axi  ldu_rd_ready_i           0.394
  kdy_ldu  ldu_rd_ready_o           0.394
  kdy_adr  ldu_req_ready_i          0.458
  kdy_ldu  ldu_req_ready_o          0.458
  kdy_dsp  ldu_room_i               0.254
  kdy_ldu  ldu_room_o               0.254
  kdy_adr  pfu_pfq_asid_i           0.554
  kdy_pfu  pfu_pfq_asid_o           0.554
  kdy_adr  pfu_pfq_mxr_i            0.584
  kdy_pfu  pfu_pfq_mxr_o            0.584
  kdy_adr  pfu_pfq_priv_i           0.590
  kdy_pfu  pfu_pfq_priv_o           0.590
  kdy_adr  pfu_pfq_sum_i            0.596
  kdy_pfu  pfu_pfq_sum_o            0.596
  kdy_adr  pfu_pfq_va_i             0.506
  kdy_pfu  pfu_pfq_va_o             0.506
  kdy_adr  pfu_pfq_valid_i          0.376
  kdy_pfu  pfu_pfq_valid_o          0.376
  kdy_adr  pfu_pfq_xlate_i          0.574
  kdy_pfu  pfu_pfq_xlate_o          0.574
  kdy_prm  prm_age_id_o             0.310
  kdy_seq  prm_age_id_i             0.310
  kdy_prm  prm_age_ok_i             0.672
  kdy_seq  prm_age_ok_o             0.672
  kdy_prm  prm_done_fflags_o        0.496
  kdy_seq  prm_done_fflags_i        0.496
  kdy_prm  prm_done_id_o            0.338
  kdy_seq  prm_done_id_i            0.338
  kdy_prm  prm_done_scalar_o        0.504
  kdy_seq  prm_done_scalar_i        0.504
  kdy_prm  prm_done_valid_o         0.754
  kdy_seq  prm_done_valid_i         0.754
  kdy_prm  prm_dst_upd_id_o         0.404
  kdy_seq  prm_dst_upd_id_i         0.404
  kdy_prm  prm_dst_upd_prog_o       0.424
  kdy_seq  prm_dst_upd_prog_i       0.424
  kdy_prm  prm_dst_upd_valid_o      0.712
  kdy_seq  prm_dst_upd_valid_i      0.712
  kdy_fpu  prm_fpu_req_a_i          0.566
  kdy_prm  prm_fpu_req_a_o          0.566
  kdy_fpu  prm_fpu_req_b_i          0.482
  kdy_prm  prm_fpu_req_b_o          0.482
  kdy_fpu  prm_fpu_req_dbl_i        0.568
  kdy_prm  prm_fpu_req_dbl_o        0.568
  kdy_fpu  prm_fpu_req_half_i       0.616
  kdy_prm  prm_fpu_req_half_o       0.616
  kdy_fpu  prm_fpu_req_op_i         0.582
  kdy_prm  prm_fpu_req_op_o         0.582
  kdy_fpu  prm_fpu_req_rm_i         0.502
  kdy_prm  prm_fpu_req_rm_o         0.502
  kdy_fpu  prm_fpu_req_valid_i      0.384
  kdy_prm  prm_fpu_req_valid_o      0.384
  kdy_dsp  prm_room_i               0.228
  kdy_prm  prm_room_o               0.228
  kdy_prm  prm_src_upd_id_o         0.348
  kdy_seq  prm_src_upd_id_i         0.348
  kdy_prm  prm_src_upd_prog_o       0.374
  kdy_seq  prm_src_upd_prog_i       0.374
  kdy_prm  prm_src_upd_valid_o      0.348
  kdy_seq  prm_src_upd_valid_i      0.348
  kdy_adr  seq_adr_valid_i          0.582
  kdy_pfu  seq_adr_valid_i          0.582
  kdy_seq  seq_adr_valid_o          0.582
  kdy_alu  seq_alu_valid_i          0.582
  kdy_seq  seq_alu_valid_o          0.582
  kdy_fpu  seq_fpu_valid_i          0.556
  kdy_seq  seq_fpu_valid_o          0.556
  kdy_dsp  seq_ift_empty_i          0.240
  kdy_seq  seq_ift_empty_o          0.240
  kdy_dsp  seq_ift_room_i           0.252
  kdy_seq  seq_ift_room_o           0.252
  kdy_adr  seq_iss_id_i             0.524
  kdy_alu  seq_iss_id_i             0.524
  kdy_fpu  seq_iss_id_i             0.524
  kdy_ldu  seq_iss_id_i             0.524
  kdy_prm  seq_iss_id_i             0.524
  kdy_seq  seq_iss_id_o             0.524
  kdy_stu  seq_iss_id_i             0.524
  kdy_ldu  seq_ldu_valid_i          0.648
  kdy_seq  seq_ldu_valid_o          0.648
  kdy_prm  seq_prm_valid_i          0.554
  kdy_seq  seq_prm_valid_o          0.554
  kdy_dsp  seq_rq_room_i            0.278
  kdy_seq  seq_rq_room_o            0.278
  kdy_seq  seq_stu_valid_o          0.662
  kdy_stu  seq_stu_valid_i          0.662
  kdy_dsp  seq_vxsat_set_i          0.878
  kdy_seq  seq_vxsat_set_o          0.878
  kdy_axi  stu_aw_addr_i            0.508
  kdy_stu  stu_aw_addr_o            0.508
  kdy_axi  stu_aw_len_i             0.524
  kdy_stu  stu_aw_len_o             0.524
  kdy_axi  stu_aw_prot_i            0.504
  kdy_stu  stu_aw_prot_o            0.504
  kdy_axi  stu_aw_valid_i           0.342
  kdy_stu  stu_aw_valid_o           0.342
  kdy_seq  stu_done_id_i            0.480
  kdy_stu  stu_done_id_o            0.480
  kdy_seq  stu_done_valid_i         0.480
  kdy_stu  stu_done_valid_o         0.480
  kdy_adr  stu_req_ready_i          0.374
  kdy_stu  stu_req_ready_o          0.374
  kdy_dsp  stu_room_i               0.252
  kdy_stu  stu_room_o               0.252
  kdy_seq  stu_src_upd_id_i         0.448
  kdy_stu  stu_src_upd_id_o         0.448
  kdy_seq  stu_src_upd_prog_i       0.408
  kdy_stu  stu_src_upd_prog_o       0.408
  kdy_seq  stu_src_upd_valid_i      0.448
  kdy_stu  stu_src_upd_valid_o      0.448
  kdy_dsp  stu_stt_empty_i          0.246
  kdy_stu  stu_stt_empty_o          0.246
  kdy_ldu  stu_stt_gen_i            0.248
  kdy_stu  stu_stt_gen_o            0.248
  kdy_ldu  stu_stt_line_i           0.284
  kdy_stu  stu_stt_line_o           0.284
  kdy_ldu  stu_stt_valid_i          0.306
  kdy_stu  stu_stt_valid_o          0.306
  kdy_axi  stu_w_data_i             0.624
  kdy_stu  stu_w_data_o             0.624
  kdy_axi  stu_w_last_i             0.534
  kdy_stu  stu_w_last_o             0.534
  kdy_axi  stu_w_strb_i             0.568
  kdy_stu  stu_w_strb_o             0.568
  kdy_axi  stu_w_valid_i            0.388
  kdy_stu  stu_w_valid_o            0.388
  kdy_adr  adr_rd_data_i            0.258
  kdy_alu  alu_rd_data_i            0.258
  kdy_fpu  fpu_rd_data_i            0.258
  kdy_prm  prm_rd_data_i            0.258
  kdy_stu  stu_rd_data_i            0.258
  kdy_vrf  vrf_rd_data_o            0.258
  kdy_adr  adr_rd_eg_o              0.308
  kdy_alu  alu_rd_eg_o              0.308
  kdy_fpu  fpu_rd_eg_o              0.308
  kdy_prm  prm_rd_eg_o              0.308
  kdy_stu  stu_rd_eg_o              0.308
  kdy_vrf  vrf_rd_eg_i              0.308
  kdy_adr  adr_rd_gnt_i             0.662
  kdy_alu  alu_rd_gnt_i             0.662
  kdy_fpu  fpu_rd_gnt_i             0.662
  kdy_prm  prm_rd_gnt_i             0.662
  kdy_stu  stu_rd_gnt_i             0.662
  kdy_vrf  vrf_rd_gnt_o             0.662
  kdy_adr  adr_rd_req_o             0.462
  kdy_alu  alu_rd_req_o             0.462
  kdy_fpu  fpu_rd_req_o             0.462
  kdy_prm  prm_rd_req_o             0.462
  kdy_stu  stu_rd_req_o             0.462
  kdy_vrf  vrf_rd_req_i             0.462
  kdy_adr  vrf_v0_i                 0.232
  kdy_alu  vrf_v0_i                 0.232
  kdy_fpu  vrf_v0_i                 0.232
  kdy_prm  vrf_v0_i                 0.232
  kdy_vrf  vrf_v0_o                 0.232
  kdy_alu  alu_wr_be_o              0.536
  kdy_fpu  fpu_wr_be_o              0.536
  kdy_ldu  ldu_wr_be_o              0.536
  kdy_prm  prm_wr_be_o              0.536
  kdy_vrf  vrf_wr_be_i              0.536
  kdy_alu  alu_wr_data_o            0.570
  kdy_fpu  fpu_wr_data_o            0.570
  kdy_ldu  ldu_wr_data_o            0.570
  kdy_prm  prm_wr_data_o            0.570
  kdy_vrf  vrf_wr_data_i            0.570
  kdy_alu  alu_wr_eg_o              0.274
  kdy_fpu  fpu_wr_eg_o              0.274
  kdy_ldu  ldu_wr_eg_o              0.274
  kdy_prm  prm_wr_eg_o              0.274
  kdy_vrf  vrf_wr_eg_i              0.274
  kdy_alu  alu_wr_gnt_i             0.642
  kdy_fpu  fpu_wr_gnt_i             0.642
  kdy_ldu  ldu_wr_gnt_i             0.642
  kdy_prm  prm_wr_gnt_i             0.642
  kdy_vrf  vrf_wr_gnt_o             0.642
  kdy_alu  alu_wr_req_o             0.456
  kdy_fpu  fpu_wr_req_o             0.456
  kdy_ldu  ldu_wr_req_o             0.456
  kdy_prm  prm_wr_req_o             0.456
  kdy_vrf  vrf_wr_req_i             0.456
}
# End of split points

# Time the ports from one register's clock
# Every port is timed against the clock at one register of the unit (the
# first flop in name order), not against clk_i at the port. This models a
# top-level clock tree that balances the flops of every unit, so the flops
# on both ends of a crossing see the same edge, and a unit's own insertion
# delay neither adds to nor takes from a port budget. Before the clock tree
# exists every register is ideal, so synthesis times the ports from the
# edge at clk_i, which is the same model.
if {[info exists ::env(PNR_CLOCK_TCL)]} {
  source $::env(PNR_CLOCK_TCL)
  set port_reference [list -reference_pin [clock_reference_pin]]
} else {
  set port_reference {}
}

# Hold every crossing for 30 ps
# Under that model a crossing changes no earlier than the sender's
# clock-to-output delay after the common edge. The sender holds its outputs
# for 30 ps (1.2% of the period, about the 32 ps clock-to-output of a DFFHQNx1
# at the fast corner) and the receiver counts on exactly that, so both ends
# state the same figure for the same net.
set crossing_hold_delay 30

# Ports of the arithmetic sub-blocks
# kdy_mul, kdy_div and kdy_fpu_div take their requests straight from pipe
# registers and their results pass a write select, so they keep 10% in
# front and 20% behind. The FMA lane is driven through the sign and
# NaN-boxing muxes and feeds the write-back merge, so it keeps 30% and 40%.
# kdy_aes takes its state and key from the operand queue heads through the
# execute stage's select, so its inputs get 30%, and its result passes the
# write select like the multiplier's. Their minimum delays are those of a
# crossing between units.
set sub_block_shares {
  kdy_mul     {0.10 0.20}
  kdy_div     {0.10 0.20}
  kdy_aes     {0.30 0.20}
  kdy_fpu_div {0.10 0.20}
  kdy_fpu_fma {0.30 0.40}
}

# Sub-block pins that the parent decodes from a unit input
# The integer write stage frees itself when the register file grants the
# write, and the multiplier and AES holds, the divider ready, the divider
# start and the AES load follow from that in the same cycle. These pins
# take the grant's split point plus 6% of the period (150 ps) for the
# decode, the port buffer and the wire across the parent, so that the
# sub-block layout sees the arrival that the parent has.
set sub_block_late_pins {
  kdy_mul  mul_hold_i   kdy_alu  alu_wr_gnt_i
  kdy_div  div_ready_i  kdy_alu  alu_wr_gnt_i
  kdy_div  div_valid_i  kdy_alu  alu_wr_gnt_i
  kdy_aes  aes_hold_i   kdy_alu  alu_wr_gnt_i
  kdy_aes  aes_load_i   kdy_alu  alu_wr_gnt_i
}
set sub_block_decode_share 0.06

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
    foreach {pin_unit pin parent parent_port} $sub_block_late_pins {
      if {$pin_unit eq $unit && $pin eq $name} {
        set share [expr {[crossing_share $parent $parent_port] + $sub_block_decode_share}]
      }
    }
    set hold_delay $crossing_hold_delay
  } elseif {[is_block_port $name]} {
    set share $block_input_share
    set hold_delay 0
  } else {
    set share [crossing_share $unit $name]
    set hold_delay $crossing_hold_delay
  }
  dict lappend input_groups [list $share $hold_delay] $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[dict exists $sub_block_shares $unit]} {
    set share [lindex [dict get $sub_block_shares $unit] 1]
    set hold_delay [expr {-$crossing_hold_delay}]
  } elseif {[is_block_port $name]} {
    set share $block_output_share
    set hold_delay 0
  } else {
    set share [expr {1.0 - [crossing_share $unit $name]}]
    set hold_delay [expr {-$crossing_hold_delay}]
  }
  dict lappend output_groups [list $share $hold_delay] $port
}

# Apply maximum and minimum port delays
dict for {delays ports} $input_groups {
  lassign $delays share hold_delay
  set_input_delay -max [expr {$share * $clock_period}] -clock clk_i {*}$port_reference $ports
  set_input_delay -min $hold_delay -clock clk_i {*}$port_reference $ports
}
dict for {delays ports} $output_groups {
  lassign $delays share hold_delay
  set_output_delay -max [expr {$share * $clock_period}] -clock clk_i {*}$port_reference $ports
  set_output_delay -min $hold_delay -clock clk_i {*}$port_reference $ports
}

# Leave the reset to layout
# rst_ni reaches every flop unbuffered until placement builds its tree, so
# it is not timed before then. The layout flow times its recovery and
# removal from clock tree synthesis on.
set_false_path -from [get_ports rst_ni]

# Report the budgets
puts "kdy_unit.sdc: $unit, [dict size $input_groups] input and [dict size $output_groups] output budgets"
