+incdir+rtl/include
rtl/wrap/fr_sync2.v
rtl/wrap/fr_rst_sync.v
rtl/wrap/fr_hs.v
rtl/wrap/fr_cg.v
rtl/wrap/fr_ram.v
rtl/wrap/fr_ram_array.v
rtl/scan/fr_host.v
rtl/scan/fr_node.v
rtl/scan/fr_cap.v
rtl/mem/fr_mbist.v
rtl/mem/fr_coll.v
rtl/mem/fr_grp.v
rtl/mem/fr_bira.v
rtl/mem/fr_fuse.v
rtl/tap/fr_tap.v
rtl/top/fr_top.v
