+incdir+rtl/include
rtl/chk/fr_hs_chk.sv
rtl/chk/fr_tap_chk.sv
rtl/chk/fr_cap_chk.sv
rtl/chk/fr_host_chk.sv
rtl/chk/fr_node_chk.sv
rtl/chk/fr_node_ring_chk.sv
rtl/chk/fr_mbist_chk.sv
rtl/chk/fr_coll_chk.sv
rtl/chk/fr_bira_chk.sv
rtl/chk/fr_fuse_chk.sv
rtl/chk/fr_cover_chk.sv
rtl/chk/fr_wrap_chk.sv
rtl/chk/fr_lbist_chk.sv
rtl/chk/fr_axi_chk.sv
