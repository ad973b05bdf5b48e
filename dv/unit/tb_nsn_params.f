rtl/nsn_pkg.sv
rtl/nsn_tap_pkg.sv
rtl/nsn_sync.sv
rtl/nsn_rst_sync.sv
rtl/nsn_clkgate.sv
rtl/nsn_ram_bank.sv
rtl/nsn_ram.sv
rtl/nsn_sav.sv
rtl/nsn_prpg.sv
rtl/nsn_psh_cap.sv
rtl/nsn_psh.sv
rtl/nsn_cmp.sv
rtl/nsn_misr.sv
rtl/nsn_occ.sv
rtl/nsn_seq.sv
rtl/nsn_tpx.sv
rtl/nsn_tpx_xbound.sv
rtl/nsn_tpx_ctrl_point.sv
rtl/nsn_tpx_obs_point.sv
rtl/nsn_fence.sv
rtl/nsn_kon_slice.sv
rtl/nsn_kon_rep.sv
rtl/nsn_kon_vdt.sv
rtl/nsn_kon.sv
rtl/nsn_fifo.sv
rtl/nsn_secded.sv
rtl/nsn_gld_port.sv
rtl/nsn_gld_div.sv
rtl/nsn_gld.sv
rtl/nsn_acc_pkg.sv
rtl/nsn_tap.sv
rtl/nsn_acc_cdc.sv
rtl/nsn_acc_mb.sv
rtl/nsn_acc_ctl.sv
rtl/nsn_acc.sv
rtl/nsn_mbist_span.sv
rtl/nsn_mbist_len.sv
rtl/nsn_mbist_seq.sv
rtl/nsn_mbist_chk.sv
rtl/nsn_mbist_chain.sv
rtl/nsn_mbist.sv
rtl/nsn_top.sv
dv/unit/tb_nsn_params.sv
