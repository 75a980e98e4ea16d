+incdir+rtl/include
rtl/wrap/fr_sync2.v
rtl/wrap/fr_rst_sync.v
rtl/wrap/fr_hs.v
rtl/wrap/fr_cg.v
rtl/wrap/fr_ram.v
rtl/wrap/fr_ram_array.v
rtl/scan/fr_host.v
rtl/scan/fr_host_in.v
rtl/scan/fr_host_pack.v
rtl/scan/fr_host_crc16.v
rtl/scan/fr_host_cfg.v
rtl/scan/fr_host_tail.v
rtl/scan/fr_host_status.v
rtl/scan/fr_host_src.v
rtl/scan/fr_node.v
rtl/scan/fr_node_ring.v
rtl/scan/fr_dcmp.v
rtl/scan/fr_cmpt.v
rtl/scan/fr_cap.v
rtl/scan/fr_lbist.v
rtl/scan/fr_wrap_cell.v
rtl/scan/fr_wrap.v
rtl/mem/fr_mbist.v
rtl/mem/fr_coll_skip.v
rtl/mem/fr_coll.v
rtl/mem/fr_grp.v
rtl/mem/fr_bira_low.v
rtl/mem/fr_bira_cnt.v
rtl/mem/fr_bira_rec.v
rtl/mem/fr_bira_tab.v
rtl/mem/fr_bira_alloc.v
rtl/mem/fr_bira.v
rtl/mem/fr_fuse_otp.v
rtl/mem/fr_fuse_chain.v
rtl/mem/fr_fuse_seq.v
rtl/mem/fr_fuse.v
rtl/tap/fr_tap_segnet.v
rtl/tap/fr_tap.v
rtl/axi/fr_axi_in.v
rtl/axi/fr_axi_out.v
rtl/axi/fr_axi_upd.v
rtl/axi/fr_axi_regs.v
rtl/axi/fr_axi_wr.v
rtl/axi/fr_axi_rd.v
rtl/axi/fr_axi.v
rtl/top/fr_top.v
