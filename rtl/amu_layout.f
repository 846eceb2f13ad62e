+incdir+rtl/include
+define+AMU_BUILD_LAYOUT
rtl/common/amu_sync.v
rtl/common/amu_reset_sync.v
rtl/common/amu_crc32.v
rtl/common/amu_ram_sp.v
rtl/common/amu_ram_1r1w.v
rtl/common/amu_ram_flop_read.v
rtl/common/amu_ecc_enc.v
rtl/common/amu_ecc_dec.v
rtl/common/amu_ecc_ram_sp.v
rtl/units/amu_cal.v
rtl/units/amu_cal_tower.v
rtl/units/amu_cfg.v
rtl/units/amu_cfg_axil.v
rtl/units/amu_cfg_bus.v
rtl/units/amu_cfg_commit.v
rtl/units/amu_cfg_decode.v
rtl/units/amu_cfg_ecc.v
rtl/units/amu_cfg_regs.v
rtl/units/amu_cfg_timing.v
rtl/units/amu_dbg.v
rtl/units/amu_dbg_access.v
rtl/units/amu_dbg_arb.v
rtl/units/amu_dbg_axi.v
rtl/units/amu_dbg_bridge_core.v
rtl/units/amu_dbg_bridge_tck.v
rtl/units/amu_dbg_cdc.v
rtl/units/amu_dbg_port.v
rtl/units/amu_dbg_regs.v
rtl/units/amu_dbg_spy_ctl.v
rtl/units/amu_dbg_spy_frame.v
rtl/units/amu_dbg_spy_in.v
rtl/units/amu_dbg_tap.v
rtl/units/amu_eg.v
rtl/units/amu_eg_seed.v
rtl/units/amu_eg_sums.v
rtl/units/amu_eg_table.v
rtl/units/amu_eg_tau.v
rtl/units/amu_jet.v
rtl/units/amu_jet_pack.v
rtl/units/amu_jet_seed.v
rtl/units/amu_jet_sums.v
rtl/units/amu_lbf.v
rtl/units/amu_lnk.v
rtl/units/amu_lnk_count.v
rtl/units/amu_lnk_regs.v
rtl/units/amu_lnk_rx.v
rtl/units/amu_lrj.v
rtl/units/amu_ofm.v
rtl/units/amu_pus.v
rtl/units/amu_pus_jcal.v
rtl/units/amu_pus_table.v
rtl/units/amu_seed_row.v
rtl/units/amu_srt.v
rtl/units/amu_srt_cmp.v
rtl/units/amu_srt_pick.v
rtl/units/amu_srt_row.v
rtl/units/amu_sum.v
rtl/units/amu_sum_cordic.v
rtl/units/amu_sum_jets.v
rtl/units/amu_sum_split.v
rtl/units/amu_sum_towers.v
rtl/units/amu_sum_trig.v
rtl/units/amu_tau.v
rtl/amu_top.v
